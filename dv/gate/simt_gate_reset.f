rtl/ttc_simt_pkg.sv
dv/simt/ttc_simt_model_pkg.sv
dv/common/ttc_apb_if.sv
dv/gate/tb_simt_gate_reset.sv
dv/models/fakeregfile_32x46.sv
