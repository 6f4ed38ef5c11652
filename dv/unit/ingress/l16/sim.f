+define+BCR_LANES=16
-f dv/unit/ingress/sim.f
