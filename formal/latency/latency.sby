[tasks]
l64 bmc
l32 bmc
cover64 cover

[options]
bmc: mode bmc
l64: depth 36
l32: depth 38
cover: mode cover
cover: depth 29

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
l64: read_slang --ignore-assertions --unroll-limit 1000000 -DBCR_LANES=64 -DBCR_N_MAX=256 -DBCR_M_MAX=4 bcr_pkg.sv bcr_xcorr_pkg.sv bcr_solve_pkg.sv ram_1p_free.sv ram_1r1w_formal.sv bcr_cordic.sv bcr_xcorr_csa.sv bcr_xcorr_acc.sv bcr_xcorr_mac.sv bcr_xcorr.sv bcr_solve_dot.sv bcr_solve_fifo.sv bcr_solve_pass.sv bcr_solve_queue.sv bcr_solve.sv --top bcr_xcorr --top bcr_solve
l32: read_slang --ignore-assertions --unroll-limit 1000000 -DBCR_LANES=32 -DBCR_N_MAX=256 -DBCR_M_MAX=4 bcr_pkg.sv bcr_xcorr_pkg.sv bcr_solve_pkg.sv ram_1p_free.sv ram_1r1w_formal.sv bcr_cordic.sv bcr_xcorr_csa.sv bcr_xcorr_acc.sv bcr_xcorr_mac.sv bcr_xcorr.sv bcr_solve_dot.sv bcr_solve_fifo.sv bcr_solve_pass.sv bcr_solve_queue.sv bcr_solve.sv --top bcr_xcorr --top bcr_solve
cover64: read_slang --ignore-assertions --unroll-limit 1000000 -DBCR_LANES=64 -DBCR_N_MAX=256 -DBCR_M_MAX=4 bcr_pkg.sv bcr_xcorr_pkg.sv bcr_solve_pkg.sv ram_1p_free.sv ram_1r1w_formal.sv bcr_cordic.sv bcr_xcorr_csa.sv bcr_xcorr_acc.sv bcr_xcorr_mac.sv bcr_xcorr.sv bcr_solve_dot.sv bcr_solve_fifo.sv bcr_solve_pass.sv bcr_solve_queue.sv bcr_solve.sv --top bcr_xcorr --top bcr_solve
l64: read_slang -DBCR_LANES=64 -DBCR_N_MAX=256 -DBCR_M_MAX=4 bcr_pkg.sv latency_check.sv --top bcr_latency_check
l32: read_slang -DBCR_LANES=32 -DBCR_N_MAX=256 -DBCR_M_MAX=4 bcr_pkg.sv latency_check.sv --top bcr_latency_check
cover64: read_slang -DBCR_LANES=64 -DBCR_N_MAX=256 -DBCR_M_MAX=4 bcr_pkg.sv latency_check.sv --top bcr_latency_check
hierarchy -top bcr_latency_check
# the datapath is cut, so the bound is proved for the control alone
cutpoint bcr_xcorr/w:u_mac.acc_next
cutpoint bcr_solve/w:pass_done
cutpoint bcr_solve/w:ram_rdata
cutpoint bcr_solve/w:tbl_valid_r
flatten
prep -top bcr_latency_check

[files]
../../rtl/bcr_pkg.sv
../../rtl/bcr_xcorr_pkg.sv
../../rtl/bcr_solve_pkg.sv
../../rtl/bcr_cordic.sv
../../rtl/bcr_xcorr_csa.sv
../../rtl/bcr_xcorr_acc.sv
../../rtl/bcr_xcorr_mac.sv
../../rtl/bcr_xcorr.sv
../../rtl/bcr_solve_dot.sv
../../rtl/bcr_solve_fifo.sv
../../rtl/bcr_solve_pass.sv
../../rtl/bcr_solve_queue.sv
../../rtl/bcr_solve.sv
../ingress/ram_1r1w_formal.sv
ram_1p_free.sv
latency_check.sv
