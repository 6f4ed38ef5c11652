# paths are relative to the repository root, where formal/run.sh runs this file

[tasks]
grants8_ci grants
grants8 grants
line8_ci line
cover8 grants
count8 grants
identity

[options]
grants8_ci: mode bmc
grants8_ci: depth 12
grants8: mode bmc
grants8: depth 16
line8_ci: mode bmc
line8_ci: depth 44
count8: mode prove
count8: depth 4
cover8: mode cover
cover8: depth 20
identity: mode bmc
identity: depth 1

[engines]
grants8_ci: smtbmc bitwuzla
grants8: smtbmc bitwuzla
line: smtbmc yices
cover8: smtbmc yices
count8: smtbmc yices
identity: smtbmc bitwuzla

[script]
grants: read_slang --ignore-assertions -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_ingress bcr_pkg.sv bcr_tr_pkg.sv delay_line_free.sv bcr_tr_ingress.sv
grants8_ci: read_slang -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_ingress_check -G LINE=0 bcr_pkg.sv bcr_tr_pkg.sv tr_ingress_sva.sv tr_ingress_check.sv
grants8: read_slang -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_ingress_check -G LINE=0 bcr_pkg.sv bcr_tr_pkg.sv tr_ingress_sva.sv tr_ingress_check.sv
cover8: read_slang -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_ingress_check -G LINE=0 bcr_pkg.sv bcr_tr_pkg.sv tr_ingress_sva.sv tr_ingress_check.sv
count8: read_slang -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_ingress_check -G LINE=0 -G COUNT=1 bcr_pkg.sv bcr_tr_pkg.sv tr_ingress_sva.sv tr_ingress_check.sv
line: read_slang --ignore-assertions -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_ingress bcr_pkg.sv bcr_tr_pkg.sv ram_1r1w_formal.sv bcr_delay_line.sv bcr_tr_ingress.sv
line: read_slang -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_ingress_check -G ONE_RESET=1 bcr_pkg.sv bcr_tr_pkg.sv tr_ingress_sva.sv tr_ingress_check.sv
identity: read_slang -D FORMAL -D BCR_LANES=8 -D BCR_TR_W_MAX=4 -D BCR_TR_D=8 --top bcr_tr_span_identity bcr_pkg.sv bcr_tr_pkg.sv span_identity.sv
count8: hierarchy -top bcr_tr_ingress_check
count8: proc
count8: flatten
count8: cd bcr_tr_ingress_check
count8: connect -set probe_count u_dut.count_r
count8: cd ..
~identity: prep -top bcr_tr_ingress_check
identity: prep -top bcr_tr_span_identity

[files]
rtl/bcr_pkg.sv
rtl/bcr_tr_pkg.sv
rtl/bcr_delay_line.sv
rtl/bcr_tr_ingress.sv
formal/ingress/ram_1r1w_formal.sv
formal/tr_ingress/delay_line_free.sv
formal/tr_ingress/tr_ingress_sva.sv
formal/tr_ingress/tr_ingress_check.sv
formal/tr_ingress/span_identity.sv
