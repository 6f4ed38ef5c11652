# paths are relative to the repository root, where formal/run.sh runs this file

[tasks]
drift8 unit
bmc8 unit
cover8 unit
limit8 limit
limit64 limit
limit_cover8 limit

[options]
drift8: mode prove
bmc8: mode bmc
bmc8: depth 50
cover8: mode cover
cover8: depth 48
limit8: mode prove
limit8: depth 3
limit64: mode prove
limit64: depth 3
limit_cover8: mode cover
limit_cover8: depth 30

[engines]
drift8: abc pdr
bmc8: abc bmc3
cover8: smtbmc yices
limit: smtbmc yices

[script]
unit: read_slang --ignore-assertions -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_timing bcr_pkg.sv bcr_tr_pkg.sv bcr_tr_coef_pkg.sv cordic_free.sv tone_free.sv gain_free.sv bcr_tr_timing_queue.sv bcr_tr_timing_engine.sv bcr_tr_timing.sv
unit: read_slang -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_drift_check bcr_pkg.sv bcr_tr_pkg.sv tr_timing_sva.sv tr_drift_check.sv
unit: prep -top bcr_tr_drift_check
# the limiter with the rule's inputs and the control words into the pipeline free
limit8: read_slang --ignore-assertions -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_timing bcr_pkg.sv bcr_tr_pkg.sv bcr_tr_coef_pkg.sv cordic_free.sv tone_free.sv gain_free.sv bcr_tr_timing_queue.sv bcr_tr_timing_engine.sv bcr_tr_timing.sv
limit8: read_slang -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_limit_check bcr_pkg.sv bcr_tr_pkg.sv tr_timing_sva.sv tr_limit_sva.sv tr_limit_check.sv
limit_cover8: read_slang --ignore-assertions -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_timing bcr_pkg.sv bcr_tr_pkg.sv bcr_tr_coef_pkg.sv cordic_free.sv tone_free.sv gain_free.sv bcr_tr_timing_queue.sv bcr_tr_timing_engine.sv bcr_tr_timing.sv
limit_cover8: read_slang -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_limit_check bcr_pkg.sv bcr_tr_pkg.sv tr_timing_sva.sv tr_limit_sva.sv tr_limit_check.sv
limit64: read_slang --ignore-assertions -D FORMAL --top bcr_tr_timing bcr_pkg.sv bcr_tr_pkg.sv bcr_tr_coef_pkg.sv cordic_free.sv tone_free.sv gain_free.sv bcr_tr_timing_queue.sv bcr_tr_timing_engine.sv bcr_tr_timing.sv
limit64: read_slang -D FORMAL --top bcr_tr_limit_check bcr_pkg.sv bcr_tr_pkg.sv tr_timing_sva.sv tr_limit_sva.sv tr_limit_check.sv
limit: hierarchy -top bcr_tr_limit_check
limit: proc
limit: flatten
limit: cd bcr_tr_limit_check
limit: cutpoint w:u_dut.u_engine.rd_valid_r w:u_dut.u_engine.rd_ctl_r w:u_dut.u_engine.strong_20_r w:u_dut.u_engine.weak_20_r w:u_dut.u_engine.pt_20_r w:u_dut.u_engine.p1_20_r w:u_dut.u_engine.pref_20_r
limit: connect -set probe_strong u_dut.u_engine.strong_20_r
limit: connect -set probe_weak u_dut.u_engine.weak_20_r
limit: connect -set probe_pt u_dut.u_engine.pt_20_r
limit: connect -set probe_p1 u_dut.u_engine.p1_20_r
limit: connect -set probe_pref u_dut.u_engine.pref_20_r
limit: connect -set probe_rule u_dut.u_engine.ctl_20
limit: connect -set probe_tail u_dut.u_engine.ctl_21
limit: connect -set probe_phi u_dut.u_engine.phi_r
limit: connect -set probe_base u_dut.u_engine.base_r
limit: connect -set probe_lim u_dut.u_engine.lim_r
limit: connect -set probe_push u_dut.phase_push
limit: connect -set probe_entry u_dut.phase_in
limit: connect -set probe_count u_dut.u_phase_queue.count_r
limit: connect -set probe_wr u_dut.u_phase_queue.wr_ptr_r
limit: connect -set probe_rd u_dut.u_phase_queue.rd_ptr_r
limit: connect -set probe_mem u_dut.u_phase_queue.mem_r
limit: cd ..
limit: check -assert
limit: prep -top bcr_tr_limit_check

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
formal/tr_drift/tr_limit_sva.sv
formal/tr_drift/tr_limit_check.sv
