+define+BCR_LANES=16
-f dv/eq/unit/ingress/sim.f
