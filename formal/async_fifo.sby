# Crossing FIFO at depth 4 and 2 data bits, both clocks free, with the synchronizers' random
# extra cycle left to the solver. The port side writes in the ingress tasks and reads in the
# egress tasks.
[tasks]
ingress
egress
ingress_bmc
egress_bmc

[options]
ingress: mode prove
egress: mode prove
ingress_bmc: mode bmc
egress_bmc: mode bmc
ingress_bmc: depth 30
egress_bmc: depth 30
multiclock on
timeout 1500

[engines]
ingress: abc pdr
egress: abc pdr
ingress_bmc: smtbmc yices
egress_bmc: smtbmc yices

[script]
ingress: read_slang -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F async_fifo.f --top um_async_fifo_formal -G PORT_WRITES=1
ingress_bmc: read_slang -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F async_fifo.f --top um_async_fifo_formal -G PORT_WRITES=1
egress: read_slang -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F async_fifo.f --top um_async_fifo_formal -G PORT_WRITES=0
egress_bmc: read_slang -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F async_fifo.f --top um_async_fifo_formal -G PORT_WRITES=0
prep -top um_async_fifo_formal
# The proof top's own flops sample every step
formalff -clk2ff w:formal_clk %co:+[CLK] w:formal_clk %d

[files]
async_fifo.f
../rtl/lib/um_sync.sv
../rtl/lib/um_async_fifo.sv
um_async_fifo_formal.sv
