-f rtl/bcr_tr_l16.f
-f dv/models/models.f
dv/tr/top/tb.sv
