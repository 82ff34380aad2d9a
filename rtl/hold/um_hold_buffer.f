../lib/um_secded_pkg.sv
../lib/um_secded_encode.sv
../lib/um_secded_decode.sv
../lib/um_ram_2p_ecc.sv
../lib/um_vote_reg.sv
um_hold_buffer.sv
