dv/rt/ttc_rt_cover.sv
