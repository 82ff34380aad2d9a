um_retry_buffer.sv
um_replay_queue.sv
um_replay_controller.sv
um_replay.sv
