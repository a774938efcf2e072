# Sector order at allocation and at the AXI port, and fence order against
# the generations that the checker counts from the request port, by
# k-induction. The bmc task runs the planted faults on the p_ properties alone.

[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 14

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top ttc_lsu_formal -f rtl/ttc_lsu_proof.f ttc_lsu_table_check.sv ttc_lsu_order_check.sv ttc_lsu_links.sv ttc_lsu_smem_check.sv ttc_lsu_checkers.sv ttc_lsu_formal.sv
cutpoint w:dut.rst_n
cutpoint w:dut.u_smem.u_bank.g_bank*.u_ram.rdata_o w:dut.u_smem.u_bank.collect_q w:dut.u_gather.data_q*
prep -top ttc_lsu_formal
bmc: chformal -assert -remove c:* c:*.p_* %d
chformal -cover -remove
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
ttc_lsu_formal.sv
