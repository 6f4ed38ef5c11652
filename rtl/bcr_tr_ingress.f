rtl/bcr_tr_ingress.sv
