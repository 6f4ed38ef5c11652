# paths are relative to the repository root, where formal/run.sh runs this file

[tasks]
delay4
delay5
delay6
delay9
banks7
banks9
out4
out6
out_banks9

[options]
mode prove
delay4: depth 8
delay5: depth 9
delay6: depth 10
delay9: depth 13
banks7: depth 11
banks9: depth 13
out4: depth 8
out6: depth 10
out_banks9: depth 13

[engines]
smtbmc yices

[script]
delay4: read_slang -D FORMAL --top bcr_delay_line_check -G DELAY=4 ram_1r1w_formal.sv bcr_delay_line.sv delay_line_sva.sv delay_line_check.sv
delay5: read_slang -D FORMAL --top bcr_delay_line_check -G DELAY=5 ram_1r1w_formal.sv bcr_delay_line.sv delay_line_sva.sv delay_line_check.sv
delay6: read_slang -D FORMAL --top bcr_delay_line_check -G DELAY=6 ram_1r1w_formal.sv bcr_delay_line.sv delay_line_sva.sv delay_line_check.sv
delay9: read_slang -D FORMAL --top bcr_delay_line_check -G DELAY=9 ram_1r1w_formal.sv bcr_delay_line.sv delay_line_sva.sv delay_line_check.sv
banks7: read_slang -D FORMAL --top bcr_delay_line_check -G DELAY=7 -G BANK_DEPTH=4 ram_1r1w_formal.sv bcr_delay_line.sv delay_line_sva.sv delay_line_check.sv
banks9: read_slang -D FORMAL --top bcr_delay_line_check -G DELAY=9 -G BANK_DEPTH=4 ram_1r1w_formal.sv bcr_delay_line.sv delay_line_sva.sv delay_line_check.sv
out4: read_slang -D FORMAL --top bcr_delay_line_check -G DELAY=4 -G OUTPUT_REG=1 ram_1r1w_formal.sv bcr_delay_line.sv delay_line_sva.sv delay_line_check.sv
out6: read_slang -D FORMAL --top bcr_delay_line_check -G DELAY=6 -G OUTPUT_REG=1 ram_1r1w_formal.sv bcr_delay_line.sv delay_line_sva.sv delay_line_check.sv
out_banks9: read_slang -D FORMAL --top bcr_delay_line_check -G DELAY=9 -G BANK_DEPTH=4 -G OUTPUT_REG=1 ram_1r1w_formal.sv bcr_delay_line.sv delay_line_sva.sv delay_line_check.sv
prep -top bcr_delay_line_check

[files]
rtl/bcr_delay_line.sv
formal/ingress/ram_1r1w_formal.sv
formal/ingress/delay_line_sva.sv
formal/ingress/delay_line_check.sv
