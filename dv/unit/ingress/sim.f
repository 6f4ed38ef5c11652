-f dv/models/models.f
rtl/bcr_pkg.sv
rtl/bcr_ram_1r1w.sv
rtl/bcr_delay_line.sv
rtl/bcr_framer.sv
rtl/bcr_burst_front.sv
rtl/bcr_ingress.sv
dv/unit/ingress/tb_ingress.sv
formal/ingress/delay_line_sva.sv
formal/ingress/ingress_sva.sv
formal/ingress/ingress_bind.sv
