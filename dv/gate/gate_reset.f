rtl/ttc_pkg.sv
dv/common/ttc_apb_if.sv
dv/gate/tb_gate_reset.sv
dv/models/fakeram7_256x32.sv
