+define+BCR_M_MAX=64
-f rtl/bcr.f
