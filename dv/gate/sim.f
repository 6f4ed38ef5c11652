// the build defines, the netlist and the cell models are given on the command line
+define+TB_DUT=tb_gate_dut
+define+TB_NO_RES_PUSH
+incdir+dv/top
rtl/bcr_pkg.sv
-f dv/models/models.f
dv/common/tb_common_pkg.sv
dv/top/tb_pkg.sv
dv/top/tb_port_checks.sv
dv/top/tb_cover.sv
dv/gate/tb_gate_dut.sv
dv/top/tb_top.sv
