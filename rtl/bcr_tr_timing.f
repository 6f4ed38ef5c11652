// tone, engine and queues of bcr_tr_timing
rtl/bcr_tr_timing_csa.sv
rtl/bcr_tr_timing_tone.sv
rtl/bcr_tr_timing_gain.sv
rtl/bcr_tr_timing_queue.sv
rtl/bcr_tr_timing_engine.sv
rtl/bcr_tr_timing.sv
