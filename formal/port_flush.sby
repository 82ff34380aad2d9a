# Port flush with both clocks and both resets free and the synchronizers' extra cycle left to the
# solver. The order tasks prove the flush alone against the order of zeros and runs that the
# crossing FIFO's proof assumes. The ingress and egress tasks run the flush with the FIFO at
# depth 4 and 2 data bits, with the port side writing or reading.
[tasks]
order
order_bmc
order_cover
ingress
egress
ingress_bmc
egress_bmc

[options]
order: mode prove
order_bmc: mode bmc
order_bmc: depth 40
order_cover: mode cover
order_cover: depth 60
ingress: mode prove
egress: mode prove
ingress_bmc: mode bmc
ingress_bmc: depth 30
egress_bmc: mode bmc
egress_bmc: depth 30
multiclock on

[engines]
order: abc pdr
order_bmc: abc bmc3
order_cover: smtbmc yices
ingress: abc pdr
egress: abc pdr
ingress_bmc: abc bmc3
egress_bmc: abc bmc3

[script]
order: read_slang -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F port_flush.f um_port_flush_order_formal.sv --top um_port_flush_order_formal
order_bmc: read_slang -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F port_flush.f um_port_flush_order_formal.sv --top um_port_flush_order_formal
order_cover: read_slang -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F port_flush.f um_port_flush_order_formal.sv --top um_port_flush_order_formal
ingress: read_slang --no-implicit-memories -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F port_flush.f um_async_fifo.sv um_port_flush_formal.sv --top um_port_flush_formal -G PORT_WRITES=1
ingress_bmc: read_slang --no-implicit-memories -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F port_flush.f um_async_fifo.sv um_port_flush_formal.sv --top um_port_flush_formal -G PORT_WRITES=1
egress: read_slang --no-implicit-memories -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F port_flush.f um_async_fifo.sv um_port_flush_formal.sv --top um_port_flush_formal -G PORT_WRITES=0
egress_bmc: read_slang --no-implicit-memories -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F port_flush.f um_async_fifo.sv um_port_flush_formal.sv --top um_port_flush_formal -G PORT_WRITES=0
order: prep -top um_port_flush_order_formal
order_bmc: prep -top um_port_flush_order_formal
order_cover: prep -top um_port_flush_order_formal
ingress: prep -top um_port_flush_formal
ingress_bmc: prep -top um_port_flush_formal
egress: prep -top um_port_flush_formal
egress_bmc: prep -top um_port_flush_formal
# The proof top's own flops take a value in every step, not on a clock of the design
formalff -clk2ff w:formal_clk %co:+[CLK] w:formal_clk %d

[files]
port_flush.f
../rtl/lib/um_sync.sv
../rtl/lib/um_async_fifo.sv
../rtl/lib/um_port_flush.sv
um_port_flush_formal.sv
um_port_flush_order_formal.sv
