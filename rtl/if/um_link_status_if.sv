// Link manager state and commands to every unit
interface um_link_status_if;
  import um_pkg::*;

  link_state_e                  state;
  tx_mode_e                     tx_mode;
  lane_map_t                    tx_lanes;
  lane_map_t                    rx_lanes;
  // Physical lanes that send alignment blocks
  logic         [NUM_LANES-1:0] tx_lane_enable;
  param_block_t                 local_param;

  // Flits are checked in check and up
  logic                         rx_enable;
  // Session confirmed: the packer may accept messages
  logic                         accept_messages;

  // One-cycle commands
  logic                         link_up;
  logic         [SEQ_WIDTH-1:0] far_expected_seq;
  logic                         retrain;
  logic                         session_end;

  modport manager(
      output state,
      output tx_mode,
      output tx_lanes,
      output rx_lanes,
      output tx_lane_enable,
      output local_param,
      output rx_enable,
      output accept_messages,
      output link_up,
      output far_expected_seq,
      output retrain,
      output session_end
  );
  modport consumer(
      input state,
      input tx_mode,
      input tx_lanes,
      input rx_lanes,
      input tx_lane_enable,
      input local_param,
      input rx_enable,
      input accept_messages,
      input link_up,
      input far_expected_seq,
      input retrain,
      input session_end
  );
endinterface
