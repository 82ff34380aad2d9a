um_pkg.sv
um_retry_if.sv
um_rx_lc_if.sv
um_alarm_if.sv
um_link_status_if.sv
um_secded_pkg.sv
um_secded_encode.sv
um_secded_decode.sv
um_ram_1p.sv
um_ram_1p_ecc.sv
um_vote_reg.sv
um_retry_buffer.sv
um_replay_queue.sv
um_replay_controller.sv
um_replay.sv
um_replay_props.sv
um_retry_data_lemmas.sv
um_replay_formal.sv
