# Port flush with both clocks and both resets free and the synchronizers' extra cycle left to the
# solver. The order tasks check the flush alone against the order of zeros and runs that the
# crossing FIFO's proof assumes, from power-on or from a settled run. The ingress and egress tasks
# run the flush with the FIFO at depth 4 and 2 data bits, with the port side writing or reading.
# Every task in make formal is bounded. The order task with abc pdr did not converge and the
# reach tasks, which fail at the step where the port side first runs again, are run by hand.
[tasks]
order
order_bmc
order_run_bmc
order_reach
order_run_reach
ingress_bmc
egress_bmc

[options]
order: mode prove
order_bmc: mode bmc
order_bmc: depth 21
order_bmc: timeout 240
order_run_bmc: mode bmc
order_run_bmc: depth 26
order_run_bmc: timeout 600
order_reach: mode bmc
order_run_reach: mode bmc
order_run_reach: depth 60
order_reach: depth 60
ingress_bmc: mode bmc
ingress_bmc: depth 19
ingress_bmc: timeout 240
egress_bmc: mode bmc
egress_bmc: depth 19
egress_bmc: timeout 240
multiclock on

[engines]
order: abc pdr
order_bmc: abc bmc3
order_run_bmc: abc bmc3
order_reach: abc bmc3
order_run_reach: abc bmc3
ingress_bmc: abc bmc3
egress_bmc: abc bmc3

[script]
order: read_slang -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F port_flush.f um_port_flush_order_formal.sv --top um_port_flush_order_formal
order_bmc: read_slang -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F port_flush.f um_port_flush_order_formal.sv --top um_port_flush_order_formal
order_run_bmc: read_slang -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F port_flush.f um_port_flush_order_formal.sv --top um_port_flush_order_formal -G FROM_RUN=1
order_run_reach: read_slang -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F port_flush.f um_port_flush_order_formal.sv --top um_port_flush_order_formal -G FROM_RUN=1 -G REACH=1
order_reach: read_slang -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F port_flush.f um_port_flush_order_formal.sv --top um_port_flush_order_formal -G REACH=1
ingress_bmc: read_slang --no-implicit-memories -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F port_flush.f um_async_fifo.sv um_port_flush_formal.sv --top um_port_flush_formal -G PORT_WRITES=1
egress_bmc: read_slang --no-implicit-memories -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F port_flush.f um_async_fifo.sv um_port_flush_formal.sv --top um_port_flush_formal -G PORT_WRITES=0
order: prep -top um_port_flush_order_formal
order_bmc: prep -top um_port_flush_order_formal
order_run_bmc: prep -top um_port_flush_order_formal
order_run_reach: prep -top um_port_flush_order_formal
order_reach: prep -top um_port_flush_order_formal
ingress_bmc: prep -top um_port_flush_formal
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
