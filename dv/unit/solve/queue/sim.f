rtl/bcr_ram_1r1w.sv
rtl/bcr_solve_fifo.sv
rtl/bcr_solve_queue.sv
-f dv/models/models.f
dv/unit/solve/queue/tb.sv
