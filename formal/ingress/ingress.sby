# paths are relative to the repository root, where formal/run.sh runs this file

[tasks]
lanes8
lanes8_ci
cover8

[options]
lanes8: mode bmc
lanes8: depth 18
lanes8_ci: mode bmc
lanes8_ci: depth 12
cover8: mode cover
cover8: depth 24

[engines]
lanes8: abc bmc3
lanes8_ci: abc bmc3
cover8: smtbmc yices

[script]
read_slang -D FORMAL -D BCR_LANES=8 -D BCR_N_MAX=256 -D BCR_M_MAX=4 --top bcr_ingress_check -G DELAY=8 bcr_pkg.sv ram_1r1w_formal.sv bcr_delay_line.sv bcr_framer.sv bcr_burst_front.sv bcr_ingress.sv ingress_sva.sv ingress_check.sv
prep -top bcr_ingress_check

[files]
rtl/bcr_pkg.sv
rtl/bcr_delay_line.sv
rtl/bcr_framer.sv
rtl/bcr_burst_front.sv
rtl/bcr_ingress.sv
formal/ingress/ram_1r1w_formal.sv
formal/ingress/ingress_sva.sv
formal/ingress/ingress_check.sv
