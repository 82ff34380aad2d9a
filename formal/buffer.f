um_pkg.sv
um_secded_pkg.sv
um_secded_encode.sv
um_secded_decode.sv
um_ram_1p.sv
um_ram_1p_ecc.sv
um_retry_buffer.sv
um_retry_buffer_lemmas.sv
um_replay_props.sv
um_retry_data_lemmas.sv
um_retry_buffer_formal.sv
