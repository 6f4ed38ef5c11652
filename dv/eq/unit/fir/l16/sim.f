+define+BCR_LANES=16
-f dv/eq/unit/fir/sim.f
