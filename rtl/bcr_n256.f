+define+BCR_N_MAX=256
-f rtl/bcr.f
