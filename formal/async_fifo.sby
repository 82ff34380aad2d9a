# Crossing FIFO at depth 4 and 2 data bits, both clocks free, with the synchronizers' random
# extra cycle left to the solver
[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 60
multiclock on
prove: timeout 600
bmc: timeout 600
cover: timeout 600

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D UM_FORMAL -D UM_SYNC_RANDOM_DELAY -F async_fifo.f --top um_async_fifo_formal
prep -top um_async_fifo_formal
formalff -clk2ff w:formal_clk %co:+[CLK] w:formal_clk %d

[files]
async_fifo.f
../rtl/lib/um_sync.sv
../rtl/lib/um_async_fifo.sv
um_async_fifo_formal.sv
