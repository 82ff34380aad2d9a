// Test wrapper for the message unpacker, with flat ports
module um_msg_unpacker_tb
  import um_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    // Release port
    input  logic                                        release_valid,
    output logic                                        release_ready,
    input  logic [                      BEAT_WIDTH-1:0] release_data,
    input  logic                                        release_first,
    input  logic                                        release_last,
    input  logic [              RECORD_COUNT_WIDTH-1:0] release_record_count,
    input  logic [                   8*MAX_RECORDS-1:0] release_directory,
    // Outputs
    output logic [                     NUM_CLASSES-1:0] m_tvalid,
    input  logic [                     NUM_CLASSES-1:0] m_tready,
    output logic [          NUM_CLASSES*BEAT_WIDTH-1:0] m_tdata,
    output logic [          NUM_CLASSES*KEEP_WIDTH-1:0] m_tkeep,
    output logic [                     NUM_CLASSES-1:0] m_tlast,
    // Credit
    output logic [     NUM_CLASSES*ROW_COUNT_WIDTH-1:0] rows_available,
    input  logic [                     NUM_CLASSES-1:0] row_consume,
    output logic [NUM_CLASSES*CREDIT_COUNTER_WIDTH-1:0] grant_counter,
    input  logic                                        rx_lc_valid,
    input  logic [                                31:0] rx_lc_link_ctrl,
    // Alarm and link
    output logic [            $bits(fatal_cause_t)-1:0] fatal,
    input  logic [            $bits(fatal_cause_t)-1:0] other_fatal,
    input  logic                                        session_end
);

  um_release_if released ();
  um_axis_bank_if egress ();
  um_credit_if credit ();
  um_rx_lc_if rx_lc ();
  um_alarm_if alarm ();
  um_link_status_if link ();
  um_events_t events;
  um_config_t config_regs;

  assign released.valid = release_valid;
  assign release_ready = released.ready;
  assign released.data = release_data;
  assign released.first = release_first;
  assign released.last = release_last;
  assign released.record_count = release_record_count;
  assign released.directory = release_directory;

  assign m_tvalid = egress.tvalid;
  assign egress.tready = m_tready;
  assign m_tdata = egress.tdata;
  assign m_tkeep = egress.tkeep;
  assign m_tlast = egress.tlast;

  assign rows_available = credit.rows_available;
  assign credit.row_consume = row_consume;
  assign grant_counter = credit.grant_counter;
  assign rx_lc.valid = rx_lc_valid;
  assign rx_lc.link_ctrl = rx_lc_link_ctrl;
  assign fatal = alarm.fatal;
  assign alarm.escalate = 1'b0;

  assign link.state = LINK_UP;
  assign link.tx_mode = TX_MODE_FLITS;
  assign link.tx_lanes = '0;
  assign link.rx_lanes = '0;
  assign link.tx_lane_enable = '1;
  assign link.local_param = '0;
  assign link.rx_enable = 1'b1;
  assign link.accept_messages = 1'b1;
  assign link.link_up = 1'b0;
  assign link.far_expected_seq = '0;
  assign link.retrain = 1'b0;
  assign link.session_end = session_end;
  assign config_regs = '0;

  um_msg_unpacker u_unpacker (
      .clk,
      .rst_n,
      .release_in (released),
      .egress,
      .credit,
      .rx_lc,
      .alarm,
      .link,
      .block_fatal(alarm.fatal | other_fatal),
      .config_regs,
      .events
  );

endmodule
