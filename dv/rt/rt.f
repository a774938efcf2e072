-f rtl/ttc_rt_full.f
dv/common/ttc_apb_if.sv
dv/common/ttc_tb_random_pkg.sv
dv/rt/ttc_rt_case_pkg.sv
dv/rt/ttc_rt_mem_pkg.sv
dv/rt/ttc_rt_port_checker.sv
dv/rt/tb_rt.sv
