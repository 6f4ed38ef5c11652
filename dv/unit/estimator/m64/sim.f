+define+BCR_M_MAX=64
-f dv/unit/estimator/sim.f
