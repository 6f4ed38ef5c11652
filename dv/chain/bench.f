+incdir+dv/top
dv/common/tb_common_pkg.sv
dv/top/tb_pkg.sv
dv/eq/top/tb_eq_pkg.sv
dv/top/tb_port_checks.sv
dv/eq/top/tb_eq_port_checks.sv
dv/chain/tb_chain.sv
