# Completion bound of loads and fences under the latency bounds of the
# harness. The prove task fails in its induction step, because no invariant
# yet caps the age of a request at its place in the unit.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 22

[engines]
prove: smtbmc bitwuzla
cover: smtbmc boolector

[script]
read_slang -D FORMAL -D TTC_LSU_LATENCY -D TTC_LSU_READY_WAIT=1 -D TTC_LSU_RESP_WAIT=2 -D TTC_LSU_BOUND=64 --top ttc_lsu_formal -f rtl/ttc_lsu_proof.f ttc_lsu_table_check.sv ttc_lsu_order_check.sv ttc_lsu_links.sv ttc_lsu_smem_check.sv ttc_lsu_checkers.sv ttc_lsu_progress_check.sv ttc_lsu_formal.sv
cutpoint w:dut.rst_n
cutpoint w:dut.u_smem.u_bank.g_bank*.u_ram.rdata_o w:dut.u_smem.u_bank.collect_q w:dut.u_gather.data_q*
prep -top ttc_lsu_formal
prove: chformal -cover -remove
chformal -remove c:*.a_irq_tracks_status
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
ttc_lsu_progress_check.sv
ttc_lsu_formal.sv
