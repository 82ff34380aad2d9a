# Hold buffer against its version before the one-cycle-later lost beat, at 4-bit numbers,
# 4 slots and 2 beats per flit, and at the design's own sizes in task full (formal/hold_miter.py)
[tasks]
prove
pdr
cover
full

[options]
prove: mode prove
prove: depth 4
full: mode prove
full: depth 4
pdr: mode prove
cover: mode cover
cover: depth 16
~full: timeout 1800
full: timeout 3600

[engines]
prove: smtbmc yices
full: smtbmc yices
pdr: abc pdr
cover: smtbmc yices

[script]
~full: read_slang --no-implicit-memories -D UM_FORMAL -F hold_miter.f --top um_hold_buffer_miter
full: read_slang --no-implicit-memories -D UM_FORMAL -F hold_miter.f --top um_hold_buffer_miter -G SEQ_BITS=10 -G HOLD_FLITS=32 -G FLIT_BEATS=8
# Port compares that reduce to a lemma's compare keep their own names
setattr -set keep 1 t:$check
prep -top um_hold_buffer_miter
# The stores leave the proof, and their outputs become free values that the miter assumes
# equal in both copies
cutpoint w:u_previous.u_store.read_data w:u_previous.u_store.read_uncorrectable w:u_previous.u_store.read_corrected w:u_current.u_store.read_data w:u_current.u_store.read_uncorrectable w:u_current.u_store.read_corrected
opt_clean

[files]
hold_miter.f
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
../build/hold_miter/um_hold_buffer_previous.sv
../rtl/hold/um_hold_buffer.sv
um_hold_buffer_miter.sv
