+define+BCR_EQ_M_MAX=4
-f dv/eq/unit/solve/sim.f
