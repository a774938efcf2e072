+define+TTC_RT_CFG_PROOF
-f rtl/ttc_rt_full.f
