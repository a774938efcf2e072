rtl/ttc_pkg.sv
rtl/ttc_fp_pkg.sv
dv/model/ttc_ref_pkg.sv
dv/top/ttc_tb_pkg.sv
dv/common/ttc_apb_if.sv
dv/top/ttc_port_checker.sv
dv/top/tb_top.sv
dv/models/fakeram7_256x32.sv
