# Crossing FIFO at depth 4 and 2 data bits with both clocks free and the synchronizers' extra
# cycle left to the solver. The port side writes in the ingress tasks and reads in the egress
# tasks. The proofs are k-inductions that the lemmas make inductive at depth 1. The bmc tasks
# search 40 steps from power-on and are meant for faults planted in a copy of the RTL.
[tasks]
ingress
egress
ingress_cover
egress_cover
ingress_bmc
egress_bmc

[options]
ingress: mode prove
ingress: depth 1
ingress: timeout 120
egress: mode prove
egress: depth 1
egress: timeout 120
ingress_cover: mode cover
ingress_cover: depth 60
ingress_cover: timeout 240
egress_cover: mode cover
egress_cover: depth 60
egress_cover: timeout 240
ingress_bmc: mode bmc
ingress_bmc: depth 40
egress_bmc: mode bmc
egress_bmc: depth 40
multiclock on

[engines]
smtbmc yices

[script]
ingress: read_slang --no-implicit-memories -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F async_fifo.f --top um_async_fifo_formal -G PORT_WRITES=1
ingress_cover: read_slang --no-implicit-memories -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F async_fifo.f --top um_async_fifo_formal -G PORT_WRITES=1
ingress_bmc: read_slang --no-implicit-memories -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F async_fifo.f --top um_async_fifo_formal -G PORT_WRITES=1
egress: read_slang --no-implicit-memories -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F async_fifo.f --top um_async_fifo_formal -G PORT_WRITES=0
egress_cover: read_slang --no-implicit-memories -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F async_fifo.f --top um_async_fifo_formal -G PORT_WRITES=0
egress_bmc: read_slang --no-implicit-memories -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F async_fifo.f --top um_async_fifo_formal -G PORT_WRITES=0
prep -top um_async_fifo_formal
# The proof top's own flops take a value in every step, not on a clock of the design
formalff -clk2ff w:formal_clk %co:+[CLK] w:formal_clk %d

[files]
async_fifo.f
../rtl/lib/um_sync.sv
../rtl/lib/um_async_fifo.sv
um_async_fifo_formal.sv
