um_pkg.sv
lib/um_secded_pkg.sv
packer/um_packer_pkg.sv
rx_checker/um_rx_check_pkg.sv
rx_checker/um_rx_crc_table_pkg.sv
sequencer/um_crc64_table_pkg.sv
unpacker/um_unpack_pkg.sv
if/um_alarm_if.sv
if/um_axis_bank_if.sv
if/um_credit_if.sv
if/um_fec_rx_if.sv
if/um_flit_if.sv
if/um_hold_if.sv
if/um_lane_status_if.sv
if/um_link_status_if.sv
if/um_release_if.sv
if/um_retry_if.sv
if/um_rx_beat_if.sv
if/um_rx_lc_if.sv
if/um_rx_status_if.sv
if/um_tx_beat_if.sv
if/um_tx_lc_if.sv
lib/um_ram_1p.sv
lib/um_ram_2p.sv
lib/um_secded_encode.sv
lib/um_secded_decode.sv
lib/um_ram_1p_ecc.sv
lib/um_ram_2p_ecc.sv
lib/um_sync.sv
lib/um_reset_tree.sv
lib/um_vote_reg.sv
packer/um_msg_packer.sv
packer/um_packer_arbiter.sv
packer/um_packer_flit_buffer.sv
packer/um_packer_ingress.sv
sequencer/um_crc64_pipe.sv
sequencer/um_flit_select.sv
sequencer/um_lc_merge.sv
sequencer/um_sequencer.sv
tx_lanes/um_block_builder.sv
tx_lanes/um_block_crc8.sv
tx_lanes/um_fec_encoder.sv
tx_lanes/um_lane_distributor.sv
tx_lanes/um_scrambler.sv
tx_lanes/um_tx_lanes.sv
rx_aligner/um_deskew.sv
rx_aligner/um_lane_lock.sv
rx_aligner/um_param_capture.sv
rx_aligner/um_rx_aligner.sv
rx_aligner/um_rx_gearbox.sv
fec_decoder/um_fec_decoder.sv
fec_decoder/um_fec_flit_buffer.sv
fec_decoder/um_gf_log.sv
fec_decoder/um_rs_locator.sv
fec_decoder/um_rs_syndrome.sv
rx_checker/um_crc_fixup.sv
rx_checker/um_lc_select.sv
rx_checker/um_nak_tracker.sv
rx_checker/um_rx_checker.sv
rx_checker/um_rx_crc.sv
rx_checker/um_rx_verdict.sv
rx_checker/um_rx_state_check.sv
replay/um_replay.sv
replay/um_replay_controller.sv
replay/um_replay_queue.sv
replay/um_retry_buffer.sv
hold/um_hold_buffer.sv
unpacker/um_credit_manager.sv
unpacker/um_directory_parser.sv
unpacker/um_msg_unpacker.sv
unpacker/um_output_fifo.sv
unpacker/um_release_check.sv
unpacker/um_rx_message_buffer.sv
unpacker/um_segment_walker.sv
unpacker/um_unpack_fifo.sv
unpacker/um_unpack_router.sv
link_manager/um_degrade_monitor.sv
link_manager/um_lane_choice.sv
link_manager/um_link_manager.sv
link_manager/um_param_filter.sv
link_manager/um_session.sv
registers/um_counter.sv
registers/um_irq.sv
registers/um_registers.sv
um_link.sv
