# paths are relative to the repository root, where formal/run.sh runs this file

[tasks]
bmc8_ci
bmc8
beats8
cover8

[options]
bmc8_ci: mode bmc
bmc8_ci: depth 20
bmc8: mode bmc
bmc8: depth 32
beats8: mode prove
beats8: depth 12
cover8: mode cover
cover8: depth 24

[engines]
bmc8_ci: abc bmc3
bmc8: abc bmc3
beats8: smtbmc yices
cover8: smtbmc yices

[script]
read_slang --ignore-assertions -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_interp --top bcr_tr_egress bcr_pkg.sv bcr_tr_pkg.sv bcr_tr_coef_pkg.sv interp_coef_free.sv interp_lane_free.sv bcr_tr_interp.sv bcr_tr_egress.sv
~beats8: read_slang -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_burst_check bcr_pkg.sv bcr_tr_pkg.sv tr_interp_sva.sv tr_egress_sva.sv tr_burst_check.sv
beats8: read_slang -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_burst_check -G FULL=0 bcr_pkg.sv bcr_tr_pkg.sv tr_interp_sva.sv tr_egress_sva.sv tr_burst_check.sv
beats8: hierarchy -top bcr_tr_burst_check
beats8: proc
beats8: flatten
beats8: cd bcr_tr_burst_check
beats8: connect -set probe_busy u_interp.busy_r
beats8: connect -set probe_left u_interp.left_r
beats8: cd ..
prep -top bcr_tr_burst_check

[files]
rtl/bcr_pkg.sv
rtl/bcr_tr_pkg.sv
rtl/bcr_tr_coef_pkg.sv
rtl/bcr_tr_interp.sv
rtl/bcr_tr_egress.sv
formal/tr_burst/interp_coef_free.sv
formal/tr_burst/interp_lane_free.sv
formal/tr_burst/tr_interp_sva.sv
formal/tr_burst/tr_egress_sva.sv
formal/tr_burst/tr_burst_check.sv
