+define+LBN_NO_RO
-f rtl/lbn_d2d.f
