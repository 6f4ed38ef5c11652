-f rtl/bcr_tr_w32.f
-f dv/models/models.f
dv/tr/top/tb.sv
