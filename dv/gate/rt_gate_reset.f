rtl/ttc_fp_pkg.sv
rtl/ttc_rt_pkg.sv
dv/common/ttc_apb_if.sv
dv/gate/tb_rt_gate_reset.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeram7_256x32.sv
