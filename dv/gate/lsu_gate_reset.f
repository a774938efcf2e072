rtl/ttc_lsu_pkg.sv
dv/common/ttc_apb_if.sv
dv/lsu/ttc_lsu_model_pkg.sv
dv/gate/tb_lsu_gate_reset.sv
dv/models/fakeram7_256x32.sv
