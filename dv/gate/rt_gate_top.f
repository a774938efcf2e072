rtl/ttc_fp_pkg.sv
rtl/ttc_rt_pkg.sv
dv/common/ttc_apb_if.sv
dv/common/ttc_tb_random_pkg.sv
dv/rt/ttc_rt_case_pkg.sv
dv/rt/ttc_rt_mem_pkg.sv
dv/rt/ttc_rt_port_checker.sv
dv/rt/tb_rt.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeram7_256x32.sv
