# paths are relative to the repository root, where formal/run.sh runs this file

[tasks]
drift8
bmc8
cover8

[options]
drift8: mode prove
bmc8: mode bmc
bmc8: depth 50
cover8: mode cover
cover8: depth 48

[engines]
drift8: abc pdr
bmc8: abc bmc3
cover8: smtbmc yices

[script]
read_slang --ignore-assertions -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_timing bcr_pkg.sv bcr_tr_pkg.sv bcr_tr_coef_pkg.sv cordic_free.sv tone_free.sv gain_free.sv bcr_tr_timing_queue.sv bcr_tr_timing_engine.sv bcr_tr_timing.sv
read_slang -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_drift_check bcr_pkg.sv bcr_tr_pkg.sv tr_timing_sva.sv tr_drift_check.sv
prep -top bcr_tr_drift_check

[files]
rtl/bcr_pkg.sv
rtl/bcr_tr_pkg.sv
rtl/bcr_tr_coef_pkg.sv
rtl/bcr_tr_timing_queue.sv
rtl/bcr_tr_timing_engine.sv
rtl/bcr_tr_timing.sv
formal/tr_drift/cordic_free.sv
formal/tr_drift/tone_free.sv
formal/tr_drift/gain_free.sv
formal/tr_drift/tr_timing_sva.sv
formal/tr_drift/tr_drift_check.sv
