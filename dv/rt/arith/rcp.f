-f rtl/ttc_fp_ext.f
dv/rt/arith/tb_rt_rcp.sv
