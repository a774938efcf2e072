-f rtl/ttc_fp_ext.f
rtl/ttc_rt_pkg.sv
rtl/ttc_rt_box_core.sv
rtl/ttc_rt_box.sv
dv/rt/arith/tb_rt_box.sv
