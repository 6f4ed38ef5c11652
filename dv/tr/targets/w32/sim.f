-f rtl/bcr_tr_w32.f
-f dv/models/models.f
dv/tr/top/tb.sv
dv/tr/targets/tb_tr_port_log.sv
