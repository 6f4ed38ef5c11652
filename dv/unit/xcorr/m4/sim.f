+define+BCR_M_MAX=4
-f dv/unit/xcorr/sim.f
