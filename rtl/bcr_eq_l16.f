+define+BCR_LANES=16
-f rtl/bcr_eq.f
