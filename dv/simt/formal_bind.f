formal/simt/ttc_simt_ref_pkg.sv
formal/simt/ttc_simt_order_check.sv
formal/simt/ttc_simt_ref_check.sv
formal/simt/ttc_simt_progress_check.sv
formal/simt/ttc_simt_checkers.sv
formal/simt/ttc_simt_formal_bind.sv
