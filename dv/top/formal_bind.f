formal/common/ttc_formal_pkg.sv
formal/common/ttc_hazard_check.sv
formal/common/ttc_hazard_links.sv
formal/common/ttc_dispatch_check.sv
formal/common/ttc_uniform_check.sv
formal/common/ttc_uniform_inv.sv
formal/common/ttc_formal_bind.sv
formal/common/ttc_credit_check.sv
