../lib/um_vote_reg.sv
um_param_filter.sv
um_lane_choice.sv
um_degrade_monitor.sv
um_session.sv
um_link_manager.sv
