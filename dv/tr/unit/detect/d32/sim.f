+define+BCR_TR_D=32
-f dv/tr/unit/detect/sim.f
