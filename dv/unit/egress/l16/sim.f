+define+BCR_LANES=16
-f dv/unit/egress/sim.f
