../lib/um_secded_pkg.sv
../lib/um_secded_encode.sv
../lib/um_secded_decode.sv
../lib/um_ram_1p_ecc.sv
../lib/um_vote_reg.sv
um_retry_buffer.sv
um_replay_queue.sv
um_replay_controller.sv
um_replay.sv
