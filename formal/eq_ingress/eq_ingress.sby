# paths are relative to the repository root, where formal/run.sh runs this file

[tasks]
lanes8
lanes8_ci
cover8

[options]
lanes8: mode bmc
lanes8: depth 24
lanes8_ci: mode bmc
lanes8_ci: depth 18
cover8: mode cover
cover8: depth 16

[engines]
lanes8: abc bmc3
lanes8_ci: abc bmc3
cover8: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D BCR_LANES=8 -D BCR_EQ_NTAPS=3 -D BCR_EQ_T_MAX=64 -D BCR_EQ_M_MAX=4 --top bcr_eq_ingress_check -G DELAY=6 bcr_pkg.sv bcr_eq_pkg.sv ram_1r1w_formal.sv bcr_delay_line.sv bcr_framer.sv bcr_burst_front.sv ingress_store_free.sv bcr_eq_ingress.sv eq_ingress_sva.sv eq_ingress_check.sv
prep -top bcr_eq_ingress_check

[files]
rtl/bcr_pkg.sv
rtl/bcr_eq_pkg.sv
rtl/bcr_delay_line.sv
rtl/bcr_framer.sv
rtl/bcr_burst_front.sv
formal/eq_ingress/ingress_store_free.sv
rtl/bcr_eq_ingress.sv
formal/ingress/ram_1r1w_formal.sv
formal/eq_ingress/eq_ingress_sva.sv
formal/eq_ingress/eq_ingress_check.sv
