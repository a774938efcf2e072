+define+TTC_LSU_CFG_SMALL
-f rtl/ttc_lsu_full.f
