um_replay_checker.sv
