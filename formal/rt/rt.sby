# Traversal unit: one response per ray, slots and bursts, beats and visit
# order, by k-induction on the checkers and the invariants. The bmc task
# runs the same assertions from reset, and the faults task the properties
# alone, for the planted faults that act within its depth. The deep task
# adds the covers of a leaf hit, pops and a full stack, which need one or two
# node steps.

[tasks]
prove
bmc
cover
deep
faults

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 36
deep: mode cover
deep: depth 64
faults: mode bmc
faults: depth 20

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc boolector
deep: smtbmc boolector
faults: smtbmc bitwuzla

[script]
~deep: read_slang -D FORMAL -D TTC_RT_CFG_PROOF --no-implicit-memories --top ttc_rt_formal rtl/ttc_fp_pkg.sv rtl/ttc_rt_pkg.sv rtl/ttc_fifo.sv rtl/ttc_rst_sync.sv rtl/ttc_ram_sp.sv rtl/ttc_ram_1r1w.sv rtl/ttc_apb_decode.sv rtl/ttc_counter_bank.sv rtl/ttc_csr_status.sv ttc_fp_rcp_free.sv ttc_fp_ext_mul_free.sv rtl/ttc_rt_setup.sv rtl/ttc_rt_intake.sv rtl/ttc_rt_fetch.sv ttc_rt_box_core_free.sv rtl/ttc_rt_box.sv ttc_rt_tri_core_free.sv rtl/ttc_rt_tri.sv rtl/ttc_rt_trav.sv rtl/ttc_rt_resp.sv rtl/ttc_rt_csr.sv rtl/ttc_rt_top.sv ttc_rt_check_pkg.sv ttc_rt_checkers.sv ttc_rt_links.sv ttc_rt_formal.sv
deep: read_slang -D FORMAL -D TTC_RT_CFG_PROOF -D TTC_RT_DEEP_COVER --no-implicit-memories --top ttc_rt_formal rtl/ttc_fp_pkg.sv rtl/ttc_rt_pkg.sv rtl/ttc_fifo.sv rtl/ttc_rst_sync.sv rtl/ttc_ram_sp.sv rtl/ttc_ram_1r1w.sv rtl/ttc_apb_decode.sv rtl/ttc_counter_bank.sv rtl/ttc_csr_status.sv ttc_fp_rcp_free.sv ttc_fp_ext_mul_free.sv rtl/ttc_rt_setup.sv rtl/ttc_rt_intake.sv rtl/ttc_rt_fetch.sv ttc_rt_box_core_free.sv rtl/ttc_rt_box.sv ttc_rt_tri_core_free.sv rtl/ttc_rt_tri.sv rtl/ttc_rt_trav.sv rtl/ttc_rt_resp.sv rtl/ttc_rt_csr.sv rtl/ttc_rt_top.sv ttc_rt_check_pkg.sv ttc_rt_checkers.sv ttc_rt_links.sv ttc_rt_formal.sv
prep -top ttc_rt_formal
cutpoint w:dut.rst_n w:dut.step_limit
prove: chformal -cover -remove
bmc: chformal -cover -remove
faults: chformal -cover -remove
faults: chformal -assert -remove c:* c:*.p_* %d
cover: chformal -assert -remove
deep: chformal -assert -remove
memory_map
opt_clean
setundef -undriven -anyseq
opt -keepdc -fast
opt_clean -purge

[files]
rtl ../../rtl
ttc_fp_rcp_free.sv
ttc_fp_ext_mul_free.sv
ttc_rt_box_core_free.sv
ttc_rt_tri_core_free.sv
ttc_rt_check_pkg.sv
ttc_rt_checkers.sv
ttc_rt_links.sv
ttc_rt_formal.sv
