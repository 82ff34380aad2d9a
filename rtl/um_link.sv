// Umangite-LL link layer, one instance per backplane neighbour
module um_link
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PHY lanes
    output logic [NUM_LANES-1:0][LANE_WIDTH-1:0] phy_tx_data,
    output logic [NUM_LANES-1:0] phy_tx_idle,
    input logic [NUM_LANES-1:0][LANE_WIDTH-1:0] phy_rx_data,
    input logic [NUM_LANES-1:0] phy_rx_valid,
    input logic [NUM_LANES-1:0] phy_signal_detect,

    // Class 0 messages in
    input logic s_axis0_tvalid,
    output logic s_axis0_tready,
    input logic [BEAT_WIDTH-1:0] s_axis0_tdata,
    input logic [KEEP_WIDTH-1:0] s_axis0_tkeep,
    input logic s_axis0_tlast,

    // Class 1 messages in
    input logic s_axis1_tvalid,
    output logic s_axis1_tready,
    input logic [BEAT_WIDTH-1:0] s_axis1_tdata,
    input logic [KEEP_WIDTH-1:0] s_axis1_tkeep,
    input logic s_axis1_tlast,

    // Class 2 messages in
    input logic s_axis2_tvalid,
    output logic s_axis2_tready,
    input logic [BEAT_WIDTH-1:0] s_axis2_tdata,
    input logic [KEEP_WIDTH-1:0] s_axis2_tkeep,
    input logic s_axis2_tlast,

    // Class 3 messages in
    input logic s_axis3_tvalid,
    output logic s_axis3_tready,
    input logic [BEAT_WIDTH-1:0] s_axis3_tdata,
    input logic [KEEP_WIDTH-1:0] s_axis3_tkeep,
    input logic s_axis3_tlast,

    // Class 0 messages out
    output logic m_axis0_tvalid,
    input logic m_axis0_tready,
    output logic [BEAT_WIDTH-1:0] m_axis0_tdata,
    output logic [KEEP_WIDTH-1:0] m_axis0_tkeep,
    output logic m_axis0_tlast,

    // Class 1 messages out
    output logic m_axis1_tvalid,
    input logic m_axis1_tready,
    output logic [BEAT_WIDTH-1:0] m_axis1_tdata,
    output logic [KEEP_WIDTH-1:0] m_axis1_tkeep,
    output logic m_axis1_tlast,

    // Class 2 messages out
    output logic m_axis2_tvalid,
    input logic m_axis2_tready,
    output logic [BEAT_WIDTH-1:0] m_axis2_tdata,
    output logic [KEEP_WIDTH-1:0] m_axis2_tkeep,
    output logic m_axis2_tlast,

    // Class 3 messages out
    output logic m_axis3_tvalid,
    input logic m_axis3_tready,
    output logic [BEAT_WIDTH-1:0] m_axis3_tdata,
    output logic [KEEP_WIDTH-1:0] m_axis3_tkeep,
    output logic m_axis3_tlast,

    // Registers
    input logic [APB_ADDR_WIDTH-1:0] apb_paddr,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    output logic apb_pready,
    output logic [31:0] apb_prdata,
    output logic apb_pslverr,
    output logic irq
);

  // Reset of each unit
  typedef enum int unsigned {
    RESET_SIGNAL_DETECT,
    RESET_PACKER,
    RESET_SEQUENCER,
    RESET_TX_LANES,
    RESET_RX_ALIGNER,
    RESET_FEC_DECODER,
    RESET_RX_CHECKER,
    RESET_REPLAY,
    RESET_HOLD_BUFFER,
    RESET_UNPACKER,
    RESET_LINK_MANAGER,
    RESET_REGISTERS,
    RESET_UNITS
  } reset_index_e;

  um_axis_bank_if ingress ();
  um_axis_bank_if egress ();
  um_credit_if credit ();
  um_flit_if packed_flit ();
  um_retry_if retry ();
  um_tx_lc_if tx_lc ();
  um_tx_beat_if tx_beat ();
  um_rx_beat_if rx_beat ();
  um_fec_rx_if fec_rx ();
  um_rx_lc_if rx_lc ();
  um_hold_if hold ();
  um_release_if released ();
  um_lane_status_if lane_status ();
  um_rx_status_if rx_status ();
  um_alarm_if alarm ();
  um_alarm_if unpacker_alarm ();
  um_link_status_if link ();

  um_config_t config_regs;
  um_status_t manager_status;
  um_status_t status;
  logic link_restart;
  logic retrain_request;
  logic [NUM_LANES-1:0] signal_detect;
  logic [6:0] retry_outstanding;
  logic [5:0] hold_occupancy;
  um_events_t packer_events;
  um_events_t sequencer_events;
  um_events_t aligner_events;
  um_events_t checker_events;
  fatal_cause_t checker_fatal;
  fatal_cause_t replay_fatal;
  fatal_cause_t sequencer_fatal;
  um_events_t replay_events;
  um_events_t unpacker_events;
  um_events_t manager_events;
  um_events_t events;
  logic [RESET_UNITS-1:0] unit_rst_n;
  logic ports_open;
  logic [NUM_LANES-1:0][LANE_WIDTH-1:0] lanes_tx_data;
  logic [NUM_LANES-1:0] lanes_tx_idle;
  logic registers_irq;

  // Reset distribution
  // Every unit enters and leaves reset two cycles after rst_n. The ports close
  // one cycle after rst_n and open with the units, and the inputs of each
  // handshake are gated as well as its outputs, so no unit takes a transfer
  // that the other side does not see.
  um_reset_tree #(
      .UNITS(RESET_UNITS)
  ) u_reset_tree (
      .clk,
      .rst_n,
      .unit_rst_n,
      .ports_open
  );

  // Message ports
  assign ingress.tvalid[0] = s_axis0_tvalid & ports_open;
  assign ingress.tdata[0] = s_axis0_tdata;
  assign ingress.tkeep[0] = s_axis0_tkeep;
  assign ingress.tlast[0] = s_axis0_tlast;
  assign s_axis0_tready = ingress.tready[0] & ports_open;

  assign ingress.tvalid[1] = s_axis1_tvalid & ports_open;
  assign ingress.tdata[1] = s_axis1_tdata;
  assign ingress.tkeep[1] = s_axis1_tkeep;
  assign ingress.tlast[1] = s_axis1_tlast;
  assign s_axis1_tready = ingress.tready[1] & ports_open;

  assign ingress.tvalid[2] = s_axis2_tvalid & ports_open;
  assign ingress.tdata[2] = s_axis2_tdata;
  assign ingress.tkeep[2] = s_axis2_tkeep;
  assign ingress.tlast[2] = s_axis2_tlast;
  assign s_axis2_tready = ingress.tready[2] & ports_open;

  assign ingress.tvalid[3] = s_axis3_tvalid & ports_open;
  assign ingress.tdata[3] = s_axis3_tdata;
  assign ingress.tkeep[3] = s_axis3_tkeep;
  assign ingress.tlast[3] = s_axis3_tlast;
  assign s_axis3_tready = ingress.tready[3] & ports_open;

  assign m_axis0_tvalid = egress.tvalid[0] & ports_open;
  assign m_axis0_tdata = egress.tdata[0];
  assign m_axis0_tkeep = egress.tkeep[0];
  assign m_axis0_tlast = egress.tlast[0];
  assign egress.tready[0] = m_axis0_tready & ports_open;

  assign m_axis1_tvalid = egress.tvalid[1] & ports_open;
  assign m_axis1_tdata = egress.tdata[1];
  assign m_axis1_tkeep = egress.tkeep[1];
  assign m_axis1_tlast = egress.tlast[1];
  assign egress.tready[1] = m_axis1_tready & ports_open;

  assign m_axis2_tvalid = egress.tvalid[2] & ports_open;
  assign m_axis2_tdata = egress.tdata[2];
  assign m_axis2_tkeep = egress.tkeep[2];
  assign m_axis2_tlast = egress.tlast[2];
  assign egress.tready[2] = m_axis2_tready & ports_open;

  assign m_axis3_tvalid = egress.tvalid[3] & ports_open;
  assign m_axis3_tdata = egress.tdata[3];
  assign m_axis3_tkeep = egress.tkeep[3];
  assign m_axis3_tlast = egress.tlast[3];
  assign egress.tready[3] = m_axis3_tready & ports_open;

  // Signal detect is asynchronous to clk
  um_sync #(
      .WIDTH(NUM_LANES),
      .RESET_VALUE('0)
  ) u_signal_detect_sync (
      .clk,
      .rst_n(unit_rst_n[RESET_SIGNAL_DETECT]),
      .async_in(phy_signal_detect),
      .sync_out(signal_detect)
  );

  // Transmit path
  um_msg_packer u_msg_packer (
      .clk,
      .rst_n(unit_rst_n[RESET_PACKER]),
      .ingress,
      .credit,
      .flit_out(packed_flit),
      .link,
      .config_regs,
      .events(packer_events)
  );

  um_sequencer u_sequencer (
      .clk,
      .rst_n(unit_rst_n[RESET_SEQUENCER]),
      .flit_in(packed_flit),
      .retry,
      .tx_lc,
      .credit,
      .beat_out(tx_beat),
      .link,
      .config_regs,
      .events(sequencer_events),
      .fatal(sequencer_fatal)
  );

  um_tx_lanes u_tx_lanes (
      .clk,
      .rst_n(unit_rst_n[RESET_TX_LANES]),
      .beat_in(tx_beat),
      .link,
      .phy_tx_data(lanes_tx_data),
      .phy_tx_idle(lanes_tx_idle)
  );

  // Lanes idle until the block is out of reset
  assign phy_tx_data = ports_open ? lanes_tx_data : '0;
  assign phy_tx_idle = ports_open ? lanes_tx_idle : '1;

  // Receive path
  um_rx_aligner u_rx_aligner (
      .clk,
      .rst_n(unit_rst_n[RESET_RX_ALIGNER]),
      .phy_rx_data,
      .phy_rx_valid,
      .signal_detect,
      .beat_out(rx_beat),
      .lane_status,
      .link,
      .config_regs,
      .events(aligner_events)
  );

  um_fec_decoder u_fec_decoder (
      .clk,
      .rst_n  (unit_rst_n[RESET_FEC_DECODER]),
      .beat_in(rx_beat),
      .fec_out(fec_rx),
      .link
  );

  um_rx_checker u_rx_checker (
      .clk,
      .rst_n (unit_rst_n[RESET_RX_CHECKER]),
      .fec_in(fec_rx),
      .hold,
      .rx_lc,
      .tx_lc,
      .rx_status,
      .link,
      .config_regs,
      .events(checker_events),
      .fatal (checker_fatal)
  );

  // Reliability
  um_replay u_replay (
      .clk,
      .rst_n(unit_rst_n[RESET_REPLAY]),
      .retry,
      .rx_lc,
      .alarm,
      .link,
      .config_regs,
      .events(replay_events),
      .outstanding(retry_outstanding),
      .fatal(replay_fatal)
  );

  um_hold_buffer u_hold_buffer (
      .clk,
      .rst_n(unit_rst_n[RESET_HOLD_BUFFER]),
      .hold,
      .release_out(released),
      .link,
      .occupancy(hold_occupancy)
  );

  um_msg_unpacker u_msg_unpacker (
      .clk,
      .rst_n(unit_rst_n[RESET_UNPACKER]),
      .release_in(released),
      .egress,
      .credit,
      .rx_lc,
      .alarm(unpacker_alarm),
      .link,
      .block_fatal(alarm.fatal),
      .config_regs,
      .events(unpacker_events)
  );

  // Fatal causes of the unpacker, the receive checker, the replay controller and the sequencer
  assign alarm.fatal = unpacker_alarm.fatal | checker_fatal | replay_fatal | sequencer_fatal;

  // Escalation comes from the replay controller alone
  assign unpacker_alarm.escalate = 1'b0;

  // Control
  um_link_manager u_link_manager (
      .clk,
      .rst_n(unit_rst_n[RESET_LINK_MANAGER]),
      .lane_status,
      .rx_status,
      .alarm,
      .link,
      .hold_empty(hold.empty),
      .config_regs,
      .link_restart,
      .retrain_request,
      .status(manager_status),
      .events(manager_events)
  );

  always_comb begin
    status = manager_status;
    status.fatal_cause = alarm.fatal;
    status.retry_outstanding = retry_outstanding;
    status.hold_occupancy = hold_occupancy;
  end

  assign events = packer_events | sequencer_events | aligner_events | checker_events | replay_events | unpacker_events | manager_events;

  um_registers u_registers (
      .clk,
      .rst_n(unit_rst_n[RESET_REGISTERS]),
      .ports_open,
      .apb_paddr,
      .apb_psel,
      .apb_penable,
      .apb_pwrite,
      .apb_pwdata,
      .apb_pstrb,
      .apb_pprot,
      .apb_pready,
      .apb_prdata,
      .apb_pslverr,
      .irq  (registers_irq),
      .config_regs,
      .link_restart,
      .retrain_request,
      .status,
      .events
  );

  // Register port
  // The registers decode no new access while the ports are closed, but pready
  // is not gated. An access decoded in the cycle rst_n falls completes in the
  // next cycle, before the reset, so no write takes effect without its pready.
  assign irq = registers_irq & ports_open;
endmodule
