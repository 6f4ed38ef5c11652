# paths are relative to the repository root, where formal/run.sh runs this file

[tasks]
sched64_ci build64
sched64 build64
wrap64
cover64 build64
short16 short
cover16 short

[options]
sched64_ci: mode bmc
sched64_ci: depth 24
sched64: mode bmc
sched64: depth 32
wrap64: mode bmc
wrap64: depth 24
cover64: mode cover
cover64: depth 32
short16: mode bmc
short16: depth 20
cover16: mode cover
cover16: depth 20
cover16: cover_assert on

[engines]
sched64_ci: abc bmc3
sched64: abc bmc3
wrap64: abc bmc3
cover64: smtbmc yices
short16: abc bmc3
cover16: smtbmc yices

[script]
# the front end takes no implication, so the module's own checks are cut from a copy
exec -- sed -e "/^  [/][/] checks$/,/^endmodule/{/^endmodule/!d;}" bcr_eq_sched.sv > bcr_eq_sched_cut.sv
# wrap64 starts the time base 12 cycles before it wraps
build64: read_slang -D FORMAL -D SYNTHESIS -D BCR_LANES=64 -D BCR_EQ_NTAPS=3 -D BCR_EQ_T_MAX=128 -D BCR_EQ_M_MAX=4 --top bcr_eq_sched_check bcr_pkg.sv bcr_eq_pkg.sv bcr_eq_sched_cut.sv eq_sched_sva.sv eq_sched_bind.sv eq_sched_check.sv
wrap64: read_slang -D FORMAL -D SYNTHESIS -D BCR_LANES=64 -D BCR_EQ_NTAPS=3 -D BCR_EQ_T_MAX=128 -D BCR_EQ_M_MAX=4 --top bcr_eq_sched_check -G NOW_START=500 bcr_pkg.sv bcr_eq_pkg.sv bcr_eq_sched_cut.sv eq_sched_sva.sv eq_sched_bind.sv eq_sched_check.sv
# short16 and cover16 take the package with the arithmetic's latencies cut, so that jobs end
# within the bound
short: exec -expect-return 0 -- python3 short_pkg.py bcr_eq_pkg.sv bcr_eq_pkg_short.sv
short: read_slang -D FORMAL -D SYNTHESIS -D BCR_LANES=16 -D BCR_EQ_NTAPS=3 -D BCR_EQ_T_MAX=64 -D BCR_EQ_M_MAX=4 --top bcr_eq_sched_check -G COVER_END=1 bcr_pkg.sv bcr_eq_pkg_short.sv bcr_eq_sched_cut.sv eq_sched_sva.sv eq_sched_bind.sv eq_sched_check.sv
prep -top bcr_eq_sched_check
# the job length table is read with a shift that gives x out of range, taken as any value
flatten
memory_map
techmap
setundef -anyseq

[files]
rtl/bcr_pkg.sv
rtl/bcr_eq_pkg.sv
rtl/bcr_eq_sched.sv
formal/eq_sched/eq_sched_sva.sv
formal/eq_sched/eq_sched_bind.sv
formal/eq_sched/eq_sched_check.sv
formal/eq_short/short_pkg.py
