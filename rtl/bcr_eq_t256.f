+define+BCR_EQ_T_MAX=256
-f rtl/bcr_eq.f
