+define+BCR_N_MAX=256
-f dv/unit/ingress/sim.f
