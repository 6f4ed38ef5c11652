+define+BCR_EQ_M_MAX=4
-f rtl/bcr_eq.f
