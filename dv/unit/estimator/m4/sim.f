+define+BCR_M_MAX=4
-f dv/unit/estimator/sim.f
