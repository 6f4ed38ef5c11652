+define+BCR_N_MAX=256
-f dv/unit/estimator/sim.f
