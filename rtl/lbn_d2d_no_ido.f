+define+LBN_NO_IDO
-f rtl/lbn_d2d.f
