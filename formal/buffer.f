um_pkg.sv
um_ram_1p.sv
um_retry_buffer.sv
um_replay_props.sv
um_retry_buffer_formal.sv
