rtl/bcr_eq_ingress.sv
