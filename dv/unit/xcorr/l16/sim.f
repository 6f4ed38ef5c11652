+define+BCR_LANES=16
-f dv/unit/xcorr/sim.f
