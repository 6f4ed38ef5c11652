+define+BCR_EQ_NTAPS=3
-f rtl/bcr_eq.f
