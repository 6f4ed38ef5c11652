+define+BCR_LANES=16
-f dv/eq/unit/cov/sim.f
