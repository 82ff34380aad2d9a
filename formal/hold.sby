# Hold buffer at 4-bit numbers, 4 slots and 2 beats per flit
[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 14
prove: timeout 100
bmc: timeout 140
cover: timeout 80

[engines]
prove: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang --no-implicit-memories -D UM_FORMAL -F hold.f --top um_hold_buffer_formal -G DATA_MASK=256'h8000000000000000000000000000000000000000000000000000000000000001 -G COUNT_MASK=4'h9 -G DIRECTORY_MASK=120'h800000000000000000000000000001
cover: read_slang --no-implicit-memories -D UM_FORMAL -F hold.f --top um_hold_buffer_formal -G DATA_MASK=256'h1 -G COUNT_MASK=4'h1 -G DIRECTORY_MASK=120'h1
bmc: read_slang --no-implicit-memories -D UM_FORMAL -F hold.f --top um_hold_buffer_formal -G DATA_MASK=256'h1 -G COUNT_MASK=4'h1 -G DIRECTORY_MASK=120'h1
prep -top um_hold_buffer_formal

[files]
hold.f
../rtl/um_pkg.sv
../rtl/lib/um_secded_pkg.sv
../rtl/if/um_hold_if.sv
../rtl/if/um_release_if.sv
../rtl/if/um_link_status_if.sv
../rtl/lib/um_ram_2p.sv
../rtl/lib/um_secded_encode.sv
../rtl/lib/um_secded_decode.sv
../rtl/lib/um_ram_2p_ecc.sv
../rtl/lib/um_vote_reg.sv
../rtl/hold/um_hold_buffer.sv
um_hold_buffer_props.sv
um_hold_buffer_formal.sv
