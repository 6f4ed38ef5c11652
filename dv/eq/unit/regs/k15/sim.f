+define+BCR_LANES=16
+define+BCR_EQ_NTAPS=15
+define+BCR_EQ_T_MAX=256
+define+BCR_EQ_M_MAX=4
-f dv/eq/unit/regs/sim.f
