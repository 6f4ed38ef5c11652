+define+BCR_LANES=16
-f dv/unit/nco/sim.f
