+define+BCR_LANES=16
-f dv/unit/cpe/sim.f
