+define+TTC_LSU_CFG_PROOF
-f rtl/ttc_lsu_full.f
