+define+BCR_LANES=16
+define+BCR_TR_W_MAX=32
+define+BCR_TR_D=32
-f dv/tr/unit/detect/sim.f
