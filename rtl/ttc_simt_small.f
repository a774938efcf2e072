+define+TTC_SIMT_CFG_SMALL
-f rtl/ttc_simt_full.f
