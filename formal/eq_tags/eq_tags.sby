# paths are relative to the repository root, where formal/run.sh runs this file

[tasks]
bmc_ci build32
bmc build32
short16 short
cover16 short

[options]
# bounded, cycle 0 in reset
~cover16: mode bmc
bmc_ci: depth 20
bmc: depth 26
short16: depth 26
cover16: mode cover
cover16: depth 26
cover16: cover_assert on

[engines]
~cover16: abc bmc3
cover16: smtbmc yices

[script]
# the unit's own assertions use implications, which the front end does not read
build32: read_slang --ignore-assertions -D FORMAL -D SYNTHESIS -D BCR_LANES=32 -D BCR_EQ_NTAPS=1 -D BCR_EQ_T_MAX=128 -D BCR_EQ_M_MAX=2 --top bcr_eq_solve bcr_pkg.sv bcr_eq_pkg.sv ram_1r1w_formal.sv ram_1p_free.sv gj_free.sv taps_free.sv bcr_eq_sched.sv bcr_eq_table.sv bcr_eq_solve.sv
# short16 and cover16 take the package with the arithmetic's latencies cut, which the stand-ins
# keep to, so that sets leave within the bound
short: exec -expect-return 0 -- python3 short_pkg.py bcr_eq_pkg.sv bcr_eq_pkg_short.sv
short: read_slang --ignore-assertions -D FORMAL -D SYNTHESIS -D EQ_FREE_TOP_W=3 -D BCR_LANES=16 -D BCR_EQ_NTAPS=3 -D BCR_EQ_T_MAX=64 -D BCR_EQ_M_MAX=2 --top bcr_eq_solve bcr_pkg.sv bcr_eq_pkg_short.sv ram_1r1w_formal.sv ram_1p_free.sv gj_free.sv taps_free.sv bcr_eq_sched.sv bcr_eq_table.sv bcr_eq_solve.sv
hierarchy -top bcr_eq_solve
# the result of the taps stand-in is taken at the unit's own wires
expose bcr_eq_solve/w:taps_valid bcr_eq_solve/w:taps bcr_eq_solve/w:fit_ok bcr_eq_solve/w:quality
build32: read_slang -D FORMAL -D SYNTHESIS -D BCR_LANES=32 -D BCR_EQ_NTAPS=1 -D BCR_EQ_T_MAX=128 -D BCR_EQ_M_MAX=2 bcr_pkg.sv bcr_eq_pkg.sv eq_tags_sva.sv eq_tags_check.sv --top bcr_eq_tags_check
short: read_slang -D FORMAL -D SYNTHESIS -D BCR_LANES=16 -D BCR_EQ_NTAPS=3 -D BCR_EQ_T_MAX=64 -D BCR_EQ_M_MAX=2 bcr_pkg.sv bcr_eq_pkg_short.sv eq_tags_sva.sv eq_tags_check.sv --top bcr_eq_tags_check
hierarchy -top bcr_eq_tags_check
flatten
# The free values of the stand-ins are undriven wires. They are driven here, before prep, which
# would otherwise take each one as x and let every reader see a value of its own.
setundef -undriven -anyseq
prep -top bcr_eq_tags_check
# Undefined values, such as a read past an array, may take any value. The shifts are mapped
# here, because the aiger step would map them after its own setundef and leave undefined bits.
memory_map
opt_clean
techmap -map +/techmap.v t:$shiftx
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/bcr_pkg.sv
rtl/bcr_eq_pkg.sv
rtl/bcr_eq_sched.sv
rtl/bcr_eq_table.sv
rtl/bcr_eq_solve.sv
formal/ingress/ram_1r1w_formal.sv
formal/eq_tags/ram_1p_free.sv
formal/eq_tags/gj_free.sv
formal/eq_tags/taps_free.sv
formal/eq_tags/eq_tags_sva.sv
formal/eq_tags/eq_tags_check.sv
formal/eq_short/short_pkg.py
