rtl/bcr_tr_detect_sum.sv
rtl/bcr_tr_detect_cand.sv
rtl/bcr_tr_detect_corr.sv
rtl/bcr_tr_detect_energy.sv
rtl/bcr_tr_detect_square.sv
rtl/bcr_tr_detect_max.sv
rtl/bcr_tr_detect_decide.sv
rtl/bcr_tr_detect.sv
