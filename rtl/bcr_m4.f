+define+BCR_M_MAX=4
-f rtl/bcr.f
