formal/rt/ttc_rt_check_pkg.sv
formal/rt/ttc_rt_checkers.sv
formal/rt/ttc_rt_links.sv
formal/rt/ttc_rt_formal_bind.sv
