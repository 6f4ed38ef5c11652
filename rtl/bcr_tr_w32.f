+define+BCR_TR_W_MAX=32
-f rtl/bcr_tr.f
