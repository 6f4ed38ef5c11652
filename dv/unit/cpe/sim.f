-f dv/models/models.f
rtl/bcr_pkg.sv
rtl/bcr_sincos_pkg.sv
rtl/bcr_ram_1r1w.sv
rtl/bcr_side_pipe.sv
rtl/bcr_nco_lut.sv
rtl/bcr_nco_rot.sv
rtl/bcr_cpe_pow4.sv
rtl/bcr_cpe_wsum.sv
rtl/bcr_cordic.sv
rtl/bcr_cpe_track.sv
rtl/bcr_cpe_delay.sv
rtl/bcr_cpe.sv
dv/unit/cpe/tb_cpe.sv
