um_hold_buffer.sv
