+define+BCR_LANES=16
-f dv/unit/estimator/sim.f
