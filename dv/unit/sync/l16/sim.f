+define+BCR_LANES=16
-f dv/unit/sync/sim.f
