+define+BCR_EQ_NTAPS=3
-f dv/eq/unit/ingress/sim.f
