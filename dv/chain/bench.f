+incdir+dv/top
dv/top/tb_pkg.sv
dv/eq/top/tb_eq_pkg.sv
dv/top/tb_port_checks.sv
dv/eq/top/tb_eq_port_checks.sv
dv/chain/tb_chain_apb.sv
dv/chain/tb_chain.sv
