+incdir+dv/eq/top
dv/common/tb_common_pkg.sv
dv/eq/top/tb_eq_pkg.sv
dv/eq/top/tb_eq_port_checks.sv
dv/eq/top/tb_eq_top.sv
dv/eq/top/tb_eq_measure.sv
