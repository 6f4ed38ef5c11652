# paths are relative to the repository root, where formal/run.sh runs this file

[tasks]
corr8
corr8_lemmas
energy8
window8 window
window64 window

[options]
# The trees have no feedback, so from the step after their latency on every state is reached
# from free inputs alone and the bound covers all later cycles. A clocked assertion is checked
# a step after the values it samples, hence one step more.
corr8: mode bmc
corr8: depth 4
# The lemmas of every tree and candidate, proved for all cycles. Each is local, so SAT
# sweeping before PDR proves the combinational ones outright (Bursa-TR verification,
# Headroom).
corr8_lemmas: mode prove
energy8: mode bmc
energy8: depth 6
window: mode prove
window: depth 4

[engines]
~corr8_lemmas: smtbmc yices
corr8_lemmas: abc fraig; pdr

[script]
corr8: read_slang -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_detect_check -G ENERGY=0 bcr_pkg.sv bcr_tr_pkg.sv bcr_tr_detect_sum.sv bcr_tr_detect_square.sv bcr_tr_detect_cand.sv bcr_tr_detect_corr.sv bcr_tr_detect_energy.sv corr_sva.sv energy_sva.sv detect_check.sv
energy8: read_slang -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_detect_check -G ENERGY=1 bcr_pkg.sv bcr_tr_pkg.sv bcr_tr_detect_sum.sv bcr_tr_detect_square.sv bcr_tr_detect_cand.sv bcr_tr_detect_corr.sv bcr_tr_detect_energy.sv corr_sva.sv energy_sva.sv detect_check.sv
corr8_lemmas: read_slang -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_lemma_check bcr_pkg.sv bcr_tr_pkg.sv bcr_tr_detect_sum.sv bcr_tr_detect_square.sv bcr_tr_detect_cand.sv bcr_tr_detect_corr.sv sum_sva.sv rows_sva.sv lemma_check.sv
corr8: prep -top bcr_tr_detect_check
corr8_lemmas: prep -top bcr_tr_lemma_check
energy8: prep -top bcr_tr_detect_check
window8: read_slang --ignore-assertions -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_timing_engine bcr_pkg.sv bcr_tr_pkg.sv bcr_tr_coef_pkg.sv cordic_free.sv gain_free.sv bcr_tr_timing_engine.sv
window8: read_slang -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_window_check bcr_pkg.sv bcr_tr_pkg.sv window_sva.sv window_check.sv
window64: read_slang --ignore-assertions -D FORMAL --top bcr_tr_timing_engine bcr_pkg.sv bcr_tr_pkg.sv bcr_tr_coef_pkg.sv cordic_free.sv gain_free.sv bcr_tr_timing_engine.sv
window64: read_slang -D FORMAL --top bcr_tr_window_check bcr_pkg.sv bcr_tr_pkg.sv window_sva.sv window_check.sv
window: hierarchy -top bcr_tr_window_check
window: proc
window: flatten
window: cd bcr_tr_window_check
window: cutpoint w:u_dut.hi_1_r w:u_dut.lo_1_r
window: connect -set probe_hi u_dut.hi_1_r
window: connect -set probe_lo u_dut.lo_1_r
window: connect -set probe_win u_dut.win_2_r
window: connect -set probe_power u_dut.a_3_r
window: cd ..
window: check -assert
window: prep -top bcr_tr_window_check

[files]
rtl/bcr_pkg.sv
rtl/bcr_tr_pkg.sv
rtl/bcr_tr_detect_sum.sv
rtl/bcr_tr_detect_square.sv
rtl/bcr_tr_detect_cand.sv
rtl/bcr_tr_detect_corr.sv
rtl/bcr_tr_detect_energy.sv
formal/tr_headroom/corr_sva.sv
formal/tr_headroom/energy_sva.sv
formal/tr_headroom/detect_check.sv
formal/tr_headroom/sum_sva.sv
formal/tr_headroom/rows_sva.sv
formal/tr_headroom/lemma_check.sv
rtl/bcr_tr_coef_pkg.sv
rtl/bcr_tr_timing_engine.sv
formal/tr_drift/cordic_free.sv
formal/tr_drift/gain_free.sv
formal/tr_headroom/window_sva.sv
formal/tr_headroom/window_check.sv
