+define+LBN_NO_LANE_REPAIR
-f rtl/lbn_d2d.f
