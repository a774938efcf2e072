-f rtl/ttc_fp_ext.f
rtl/ttc_rt_pkg.sv
rtl/ttc_ram_1r1w.sv
rtl/ttc_rt_tri_core.sv
rtl/ttc_rt_tri.sv
dv/rt/arith/tb_rt_tri.sv
