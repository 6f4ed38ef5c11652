rtl/bcr_pkg.sv
rtl/bcr_sincos_pkg.sv
rtl/bcr_side_pipe.sv
rtl/bcr_nco_lut.sv
rtl/bcr_nco_rot.sv
rtl/bcr_nco_phase.sv
rtl/bcr_nco.sv
dv/unit/nco/tb_nco.sv
