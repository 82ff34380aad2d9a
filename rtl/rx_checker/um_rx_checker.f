../lib/um_vote_reg.sv
um_rx_crc_table_pkg.sv
um_rx_check_pkg.sv
um_rx_crc.sv
um_crc_fixup.sv
um_nak_tracker.sv
um_lc_select.sv
um_rx_verdict.sv
um_rx_state_check.sv
um_rx_checker.sv
