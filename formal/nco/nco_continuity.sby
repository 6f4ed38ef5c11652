# lanes16 and bmc8 are bounded because deeper runs did not finish. The 16-lane
# induction took 12 minutes, and 16 lanes at depth 7 and 8 lanes at depth 10 ran
# past 4 and 15 minutes.
[tasks]
lanes8 prove
lanes16 bmc
bmc8 bmc
cover8 cover

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
lanes16: depth 6
bmc8: depth 8
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
lanes8: read_slang -DBCR_LANES=8 bcr_pkg.sv bcr_sincos_pkg.sv bcr_side_pipe.sv bcr_nco_lut.sv bcr_nco_rot.sv bcr_nco_phase.sv bcr_nco.sv bcr_nco_formal.sv --top bcr_nco_formal
lanes16: read_slang -DBCR_LANES=16 bcr_pkg.sv bcr_sincos_pkg.sv bcr_side_pipe.sv bcr_nco_lut.sv bcr_nco_rot.sv bcr_nco_phase.sv bcr_nco.sv bcr_nco_formal.sv --top bcr_nco_formal
bmc8: read_slang -DBCR_LANES=8 bcr_pkg.sv bcr_sincos_pkg.sv bcr_side_pipe.sv bcr_nco_lut.sv bcr_nco_rot.sv bcr_nco_phase.sv bcr_nco.sv bcr_nco_formal.sv --top bcr_nco_formal
cover8: read_slang -DBCR_LANES=8 bcr_pkg.sv bcr_sincos_pkg.sv bcr_side_pipe.sv bcr_nco_lut.sv bcr_nco_rot.sv bcr_nco_phase.sv bcr_nco.sv bcr_nco_formal.sv --top bcr_nco_formal
prep -top bcr_nco_formal

[files]
rtl/bcr_pkg.sv
rtl/bcr_sincos_pkg.sv
rtl/bcr_side_pipe.sv
rtl/bcr_nco_lut.sv
rtl/bcr_nco_rot.sv
rtl/bcr_nco_phase.sv
rtl/bcr_nco.sv
formal/nco/bcr_nco_formal.sv
