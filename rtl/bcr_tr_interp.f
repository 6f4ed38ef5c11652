rtl/bcr_tr_interp_coef.sv
rtl/bcr_tr_interp_lane.sv
rtl/bcr_tr_interp.sv
