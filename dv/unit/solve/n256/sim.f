+define+BCR_N_MAX=256
-f dv/unit/solve/sim.f
