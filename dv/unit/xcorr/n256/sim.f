+define+BCR_N_MAX=256
-f dv/unit/xcorr/sim.f
