rtl/ttc_fp_pkg.sv
rtl/ttc_fp_mul.sv
rtl/ttc_fp_align.sv
rtl/ttc_fp_lza.sv
rtl/ttc_fp_add.sv
rtl/ttc_fp_round.sv
rtl/ttc_fp_ext_add.sv
rtl/ttc_fp_ext_mul.sv
rtl/ttc_fp_dot2.sv
rtl/ttc_fp_rcp_table.sv
rtl/ttc_fp_rcp.sv
