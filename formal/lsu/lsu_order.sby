# One writeback per load and fence and none per store, AXI IDs and entry
# freeing, by k-induction on the checkers and the unit invariants. The bmc
# task runs the planted faults on the p_ properties alone.

[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24
bmc: mode bmc
bmc: depth 14

[engines]
prove: smtbmc bitwuzla
cover: smtbmc boolector
bmc: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D TTC_LSU_NO_FENCES --top ttc_lsu_formal -f rtl/ttc_lsu_proof.f ttc_lsu_table_check.sv ttc_lsu_order_check.sv ttc_lsu_links.sv ttc_lsu_smem_check.sv ttc_lsu_checkers.sv ttc_lsu_formal.sv
cutpoint w:dut.rst_n
cutpoint w:dut.u_smem.u_bank.g_bank*.u_ram.rdata_o w:dut.u_smem.u_bank.collect_q w:dut.u_gather.data_q*
prep -top ttc_lsu_formal
bmc: chformal -assert -remove c:* c:*.p_* %d
~cover: chformal -cover -remove
chformal -remove c:*.a_irq_tracks_status c:*.a_closed_epoch_clear
memory_map
opt_clean
setundef -undriven -anyseq
opt -keepdc -fast
opt_clean -purge

[files]
rtl ../../rtl
ttc_lsu_table_check.sv
ttc_lsu_order_check.sv
ttc_lsu_links.sv
ttc_lsu_smem_check.sv
ttc_lsu_checkers.sv
ttc_lsu_formal.sv
