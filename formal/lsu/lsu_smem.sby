# One access per bank and cycle, and exactly max(1, D) passes per shared
# instruction, on the shared memory path alone with free instructions, by
# k-induction. The bmc task runs the planted faults on the p_ properties
# alone.

[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16
bmc: mode bmc
bmc: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc boolector
bmc: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top ttc_lsu_smem_formal -f rtl/ttc_lsu_proof.f ttc_lsu_smem_check.sv ttc_lsu_smem_formal.sv
prep -top ttc_lsu_smem_formal
bmc: chformal -assert -remove c:* c:*.p_* %d
~cover: chformal -cover -remove
memory_map
opt_clean
setundef -undriven -anyseq
opt -keepdc -fast
opt_clean -purge

[files]
rtl ../../rtl
ttc_lsu_smem_check.sv
ttc_lsu_smem_formal.sv
