# Group, barrier, fault and progress rules of the SIMT unit, by k-induction
# on the reference state and the invariants that tie it to the design. A
# depth of 7 spans a pass from its take to its queue entry. The cover task
# shows that the properties are not vacuous. The bmc task runs the planted
# faults on the p_ properties alone.

[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 7
cover: mode cover
cover: depth 26
bmc: mode bmc
bmc: depth 26

[engines]
prove: smtbmc bitwuzla
cover: smtbmc boolector
bmc: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top ttc_simt_formal -f rtl/ttc_simt_proof.f ttc_simt_ref_pkg.sv ttc_simt_order_check.sv ttc_simt_ref_check.sv ttc_simt_progress_check.sv ttc_simt_checkers.sv ttc_simt_formal.sv
cutpoint w:dut.rst_n
prep -top ttc_simt_formal
bmc: chformal -assert -remove c:* c:*.p_* %d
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
