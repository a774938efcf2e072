+define+TTC_RT_CFG_SMALL
-f rtl/ttc_rt_full.f
