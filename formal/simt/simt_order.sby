# One response for every accepted request, in order, and none for a
# discarded one, by k-induction on the order checker and its invariants.
# The thread state plays no part, so the reference checker is left out, and
# so are the five unit invariants on thread masks, which formal-simt-threads
# proves. The bmc task runs the planted faults on the p_ properties alone.

[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 28

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D TTC_SIMT_ORDER_ONLY --top ttc_simt_formal -f rtl/ttc_simt_proof.f ttc_simt_ref_pkg.sv ttc_simt_order_check.sv ttc_simt_ref_check.sv ttc_simt_progress_check.sv ttc_simt_checkers.sv ttc_simt_formal.sv
cutpoint w:dut.rst_n
prep -top ttc_simt_formal
bmc: chformal -assert -remove c:* c:*.p_* %d
chformal -remove c:*.a_s5_masks_apart c:*.a_s5_early_set c:*.a_s4_early_barrier c:*.a_applied_none_running c:*.a_applied_wait_legal
memory_map
opt_clean
setundef -undriven -anyseq
opt -keepdc -fast
opt_clean -purge

[files]
rtl ../../rtl
ttc_simt_ref_pkg.sv
ttc_simt_order_check.sv
ttc_simt_ref_check.sv
ttc_simt_progress_check.sv
ttc_simt_checkers.sv
ttc_simt_formal.sv
