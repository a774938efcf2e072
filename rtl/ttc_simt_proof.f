+define+TTC_SIMT_CFG_PROOF
-f rtl/ttc_simt_full.f
