// the build defines, the netlist and the cell models are given on the command line
+define+TB_DUT=tb_gate_eq_dut
+incdir+dv/eq/top
rtl/bcr_pkg.sv
rtl/bcr_eq_pkg.sv
-f dv/models/models.f
dv/common/tb_common_pkg.sv
dv/eq/top/tb_eq_pkg.sv
dv/eq/top/tb_eq_port_checks.sv
dv/gate/tb_gate_eq_dut.sv
dv/eq/top/tb_eq_top.sv
