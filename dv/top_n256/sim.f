-f rtl/bcr_n256.f
-f dv/models/models.f
dv/top/tb_pkg.sv
dv/top/tb_port_checks.sv
dv/top/tb_cover.sv
dv/top/tb_top.sv
