# The order properties and the invariants between units are proved by
# k-induction. A clocked assertion checks the values of the step before, so
# a depth of 2 is a one-step induction. The cover task shows that the
# properties are not vacuous, and the bounded task runs the planted faults.

[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 13
bmc: mode bmc
bmc: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc boolector
bmc: smtbmc yices

[script]
!grep -v '/ttc_spipe\.sv$' rtl/ttc_full.f > rtl_proof.f
read_slang -D TTC_CFG_SMALL -D FORMAL --top ttc_hazard_formal -f rtl_proof.f common/ttc_formal_pkg.sv common/ttc_spipe_free.sv common/ttc_formal_env.sv common/ttc_grant_rules.sv common/ttc_formal_bench.sv common/ttc_hazard_check.sv common/ttc_hazard_links.sv ttc_hazard_formal.sv
cutpoint w:u_bench.dut.rst_n
cutpoint w:u_bench.dut.rgnt w:u_bench.dut.wgnt w:u_bench.dut.sub_cmd w:u_bench.dut.act_ev
prep -top ttc_hazard_formal
setundef -undriven -anyseq
memory_map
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
ttc_hazard_formal.sv
