../lib/um_vote_reg.sv
um_hold_buffer.sv
