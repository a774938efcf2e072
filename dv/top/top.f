-f rtl/ttc_full.f
dv/model/ttc_ref_pkg.sv
dv/top/ttc_tb_pkg.sv
dv/common/ttc_apb_if.sv
dv/top/ttc_port_checker.sv
dv/top/tb_top.sv
dv/top/ttc_tb_cover.sv
