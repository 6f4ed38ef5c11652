+define+BCR_EQ_M_MAX=4
-f dv/eq/unit/ingress/sim.f
