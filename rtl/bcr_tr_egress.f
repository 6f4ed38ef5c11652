rtl/bcr_tr_egress.sv
