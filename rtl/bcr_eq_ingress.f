rtl/bcr_eq_ingress_store.sv
rtl/bcr_eq_ingress.sv
