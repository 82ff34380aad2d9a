um_pkg.sv
um_secded_pkg.sv
um_hold_if.sv
um_release_if.sv
um_link_status_if.sv
um_ram_2p.sv
um_secded_encode.sv
um_secded_decode.sv
um_ram_2p_ecc.sv
um_vote_reg.sv
um_hold_buffer_previous.sv
um_hold_buffer.sv
um_hold_buffer_miter.sv
