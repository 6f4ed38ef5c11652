+incdir+dv/top
-f dv/models/models.f
dv/common/tb_common_pkg.sv
dv/top/tb_pkg.sv
dv/top/tb_port_checks.sv
dv/top/tb_cover.sv
dv/top/tb_sat_cover.sv
dv/top/tb_top.sv
formal/latency/latency_sva.sv
formal/latency/latency_bind.sv
