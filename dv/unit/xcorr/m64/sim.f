+define+BCR_M_MAX=64
-f dv/unit/xcorr/sim.f
