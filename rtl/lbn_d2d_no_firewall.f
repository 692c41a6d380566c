+define+LBN_NO_FIREWALL
-f rtl/lbn_d2d.f
