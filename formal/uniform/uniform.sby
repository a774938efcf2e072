# Unbounded proof of the U property by k-induction, in its stored and its
# capture form, with the invariants between units that ttc_uniform_inv and
# the unit assertion sections state. The cover task shows that the
# properties are not vacuous. The bmc task, a bounded run from reset, finds
# the step at which a planted fault first breaks a property.

[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 14
bmc: mode bmc
bmc: depth 14

[engines]
prove: smtbmc bitwuzla
cover: smtbmc boolector
bmc: smtbmc yices

[script]
!grep -v -E '/ttc_(spipe|collect|collect_age|collect_oldest|collect_rr|vcu|scu)\.sv$' rtl/ttc_full.f > rtl_proof.f
read_slang -D TTC_CFG_SMALL -D FORMAL -I rtl --top ttc_uniform_formal -f rtl_proof.f ttc_uniform_units.sv common/ttc_formal_pkg.sv common/ttc_spipe_free.sv common/ttc_formal_env.sv common/ttc_grant_rules.sv common/ttc_formal_bench.sv common/ttc_uniform_check.sv common/ttc_uniform_inv.sv ttc_uniform_formal.sv
cutpoint w:u_bench.dut.rst_n
prep -top ttc_uniform_formal
memory_map -rom-only
setundef -undriven -anyseq
opt_clean
bmuxmap
demuxmap
pmuxtree
opt_clean
splitcells
splitnets -driver
opt_clean -purge
opt -keepdc -fast
splitcells
opt_clean -purge

[files]
rtl ../../rtl
common ../common
ttc_uniform_formal.sv
ttc_uniform_units.sv
