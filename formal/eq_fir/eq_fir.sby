# paths are relative to the repository root, where formal/run.sh runs this file

[tasks]
banks4
banks4_pdr
zero4
cover4

[options]
banks4: mode bmc
banks4: depth 24
banks4_pdr: mode prove
zero4: mode bmc
zero4: depth 10
cover4: mode cover
cover4: depth 16

[engines]
banks4: abc bmc3
banks4_pdr: abc pdr
zero4: abc bmc3
cover4: smtbmc yices

[script]
# the front end takes no implication, so the module's own checks are cut from a copy
exec -- sed -e "/^  [/][/] checks$/,/^endmodule/{/^endmodule/!d;}" bcr_eq_fir.sv > bcr_eq_fir_cut.sv
read_slang -D FORMAL -D SYNTHESIS -D BCR_LANES=4 -D BCR_EQ_NTAPS=3 -D BCR_EQ_T_MAX=64 -D BCR_EQ_M_MAX=4 --top bcr_eq_fir_check bcr_pkg.sv bcr_eq_pkg.sv bcr_eq_fir_pkg.sv bcr_eq_fir_lane.sv bcr_eq_fir_cut.sv eq_fir_sva.sv eq_fir_bind.sv eq_fir_check.sv
prep -top bcr_eq_fir_check
# the output lanes bring in every multiplier, so they have a short task of their own
~zero4: select -assert-count 6 c:u_dut.u_eq_fir_sva.a_*
~zero4: delete c:u_dut.u_eq_fir_sva.a_out_lanes_zero
zero4: select -assert-count 6 c:u_dut.u_eq_fir_sva.a_*
zero4: delete c:u_dut.u_eq_fir_sva.a_* c:u_dut.u_eq_fir_sva.a_out_lanes_zero %d

[files]
rtl/bcr_pkg.sv
rtl/bcr_eq_pkg.sv
rtl/bcr_eq_fir_pkg.sv
rtl/bcr_eq_fir_lane.sv
rtl/bcr_eq_fir.sv
formal/eq_fir/eq_fir_sva.sv
formal/eq_fir/eq_fir_bind.sv
formal/eq_fir/eq_fir_check.sv
