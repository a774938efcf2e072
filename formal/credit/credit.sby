# The credit delay of the scalar pipelines, by k-induction on the invariants
# of the harness. The cover task reaches the delay. The bmc task is for the
# planted faults only.

[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 104
bmc: mode bmc
bmc: depth 20

[engines]
smtbmc yices

[script]
prove: read_slang -D TTC_CFG_SMALL -D FORMAL --top ttc_credit_formal rtl/ttc_pkg.sv rtl/ttc_fifo.sv rtl/ttc_uniform_detect.sv rtl/ttc_wb_port_queue.sv rtl/ttc_wb_lane.sv rtl/ttc_wb.sv common/ttc_spipe_free.sv common/ttc_grant_rules.sv ttc_credit_formal.sv
bmc: read_slang -D TTC_CFG_SMALL -D FORMAL --top ttc_credit_formal rtl/ttc_pkg.sv rtl/ttc_fifo.sv rtl/ttc_uniform_detect.sv rtl/ttc_wb_port_queue.sv rtl/ttc_wb_lane.sv rtl/ttc_wb.sv common/ttc_spipe_free.sv common/ttc_grant_rules.sv ttc_credit_formal.sv
cover: read_slang -D TTC_CFG_SMALL -D FORMAL -D CREDIT_NARROW --top ttc_credit_formal rtl/ttc_pkg.sv rtl/ttc_fifo.sv rtl/ttc_uniform_detect.sv rtl/ttc_wb_port_queue.sv rtl/ttc_wb_lane.sv rtl/ttc_wb.sv common/ttc_spipe_free.sv common/ttc_grant_rules.sv ttc_credit_formal.sv
prep -top ttc_credit_formal

[files]
rtl ../../rtl
common ../common
ttc_credit_formal.sv
