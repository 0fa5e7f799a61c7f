dv/sim/RM_IHPSG13_1P_1024x32_c2_bm_bist.v
