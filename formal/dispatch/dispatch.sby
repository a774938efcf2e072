# Exactly-once dispatch and dispatch within a bound, both by k-induction on
# the invariants of the collectors and the harness. The cover tasks show
# that the assumptions of each leave the cases of interest reachable. The
# bmc task is for the planted faults only.

[tasks]
prove
bound
cover
reach
bmc

[options]
prove: mode prove
prove: depth 2
bound: mode prove
bound: depth 2
cover: mode cover
cover: depth 16
reach: mode cover
reach: depth 14
bmc: mode bmc
bmc: depth 12

[engines]
prove: smtbmc yices
bound: smtbmc bitwuzla
cover: smtbmc boolector
reach: smtbmc boolector
bmc: smtbmc yices

[script]
!grep -v -E '/ttc_(spipe|collect|collect_age|collect_oldest|collect_rr|vcu|scu)\.sv$' rtl/ttc_full.f > rtl_proof.f
prove: read_slang -D TTC_CFG_SMALL -D FORMAL -I rtl --top ttc_dispatch_formal -f rtl_proof.f ttc_collect_proof.sv common/ttc_formal_pkg.sv common/ttc_spipe_free.sv common/ttc_formal_env.sv common/ttc_grant_rules.sv common/ttc_formal_bench.sv common/ttc_dispatch_check.sv ttc_dispatch_formal.sv
bmc: read_slang -D TTC_CFG_SMALL -D FORMAL -I rtl --top ttc_dispatch_formal -f rtl_proof.f ttc_collect_proof.sv common/ttc_formal_pkg.sv common/ttc_spipe_free.sv common/ttc_formal_env.sv common/ttc_grant_rules.sv common/ttc_formal_bench.sv common/ttc_dispatch_check.sv ttc_dispatch_formal.sv
bound: read_slang -D TTC_CFG_SMALL -D FORMAL -D DISPATCH_BOUND -I rtl --top ttc_dispatch_formal -f rtl_proof.f ttc_collect_proof.sv common/ttc_formal_pkg.sv common/ttc_spipe_free.sv common/ttc_formal_env.sv common/ttc_grant_rules.sv common/ttc_formal_bench.sv common/ttc_dispatch_check.sv ttc_dispatch_formal.sv
reach: read_slang -D TTC_CFG_SMALL -D FORMAL -D DISPATCH_BOUND -I rtl --top ttc_dispatch_formal -f rtl_proof.f ttc_collect_proof.sv common/ttc_formal_pkg.sv common/ttc_spipe_free.sv common/ttc_formal_env.sv common/ttc_grant_rules.sv common/ttc_formal_bench.sv common/ttc_dispatch_check.sv ttc_dispatch_formal.sv
cover: read_slang -D TTC_CFG_SMALL -D FORMAL -I rtl --top ttc_dispatch_formal -f rtl_proof.f ttc_collect_proof.sv common/ttc_formal_pkg.sv common/ttc_spipe_free.sv common/ttc_formal_env.sv common/ttc_grant_rules.sv common/ttc_formal_bench.sv common/ttc_dispatch_check.sv ttc_dispatch_formal.sv
# The units whose outputs are cut keep their own assertions out of this proof
chformal -remove c:u_bench.dut.u_scoreboard.* c:u_bench.dut.u_wb.* c:u_bench.dut.u_vrf.* c:u_bench.dut.u_bank_arb.*
cutpoint w:u_bench.dut.rst_n
cutpoint w:u_bench.dut.head_hazard w:u_bench.dut.head_src_u w:u_bench.dut.warp_pending w:u_bench.dut.lookup_pending w:u_bench.dut.lookup_u w:u_bench.dut.sb_idle
cutpoint w:u_bench.dut.wb_ready w:u_bench.dut.spipe_credit w:u_bench.dut.wreq_valid w:u_bench.dut.wreq w:u_bench.dut.wdone_valid w:u_bench.dut.wdone w:u_bench.dut.retire_wb w:u_bench.dut.err_wb w:u_bench.dut.wb_idle
cutpoint w:u_bench.dut.rgnt w:u_bench.dut.wgnt w:u_bench.dut.sub_cmd w:u_bench.dut.act_ev w:u_bench.dut.rdata
prep -top ttc_dispatch_formal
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
ttc_collect_proof.sv
ttc_dispatch_formal.sv
