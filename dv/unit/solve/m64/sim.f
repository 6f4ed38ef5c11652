+define+BCR_M_MAX=64
-f dv/unit/solve/sim.f
