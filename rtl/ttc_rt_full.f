-f rtl/ttc_fp_ext.f
rtl/ttc_rt_pkg.sv
rtl/ttc_fifo.sv
rtl/ttc_rst_sync.sv
rtl/ttc_ram_sp.sv
rtl/ttc_ram_1r1w.sv
rtl/ttc_apb_decode.sv
rtl/ttc_counter_bank.sv
rtl/ttc_csr_status.sv
rtl/ttc_rt_setup.sv
rtl/ttc_rt_intake.sv
rtl/ttc_rt_fetch.sv
rtl/ttc_rt_box_core.sv
rtl/ttc_rt_box.sv
rtl/ttc_rt_tri_core.sv
rtl/ttc_rt_tri.sv
rtl/ttc_rt_trav.sv
rtl/ttc_rt_resp.sv
rtl/ttc_rt_csr.sv
rtl/ttc_rt_top.sv
