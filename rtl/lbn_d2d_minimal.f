+define+LBN_NO_LANE_REPAIR
+define+LBN_NO_FIREWALL
+define+LBN_NO_IDO
+define+LBN_NO_RO
-f rtl/lbn_d2d.f
