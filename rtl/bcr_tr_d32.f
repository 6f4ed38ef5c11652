+define+BCR_TR_D=32
-f rtl/bcr_tr.f
