+define+BCR_LANES=16
+define+BCR_EQ_NTAPS=15
+define+BCR_EQ_T_MAX=256
-f dv/eq/unit/fir/sim.f
