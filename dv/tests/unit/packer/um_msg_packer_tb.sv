// Flat-port wrapper of the message packer for the unit testbench
module um_msg_packer_tb
  import um_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [                NUM_CLASSES-1:0] s_tvalid,
    output logic [                NUM_CLASSES-1:0] s_tready,
    input  logic [     NUM_CLASSES*BEAT_WIDTH-1:0] s_tdata,
    input  logic [     NUM_CLASSES*KEEP_WIDTH-1:0] s_tkeep,
    input  logic [                NUM_CLASSES-1:0] s_tlast,
    input  logic [NUM_CLASSES*ROW_COUNT_WIDTH-1:0] rows_available,
    output logic [                NUM_CLASSES-1:0] row_consume,
    output logic                                   flit_valid,
    input  logic                                   flit_ready,
    output logic [                 BEAT_WIDTH-1:0] flit_data,
    output logic [          BEAT_PARITY_WIDTH-1:0] flit_parity,
    output logic                                   flit_last,
    input  logic                                   accept_messages,
    input  logic                                   session_end,
    input  logic [                            7:0] pause_timeout,
    output logic                                   ingress_drop,
    output logic                                   ingress_abort,
    output logic                                   other_events
);

  um_axis_bank_if ingress ();
  um_credit_if credit ();
  um_flit_if flit_out ();
  um_link_status_if link ();
  um_config_t config_regs;
  um_events_t events;
  um_events_t other_fields;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    assign ingress.tvalid[c] = s_tvalid[c];
    assign ingress.tdata[c] = s_tdata[c*BEAT_WIDTH+:BEAT_WIDTH];
    assign ingress.tkeep[c] = s_tkeep[c*KEEP_WIDTH+:KEEP_WIDTH];
    assign ingress.tlast[c] = s_tlast[c];
    assign credit.rows_available[c] = rows_available[c*ROW_COUNT_WIDTH+:ROW_COUNT_WIDTH];
  end
  assign s_tready = ingress.tready;
  assign row_consume = credit.row_consume;
  assign credit.grant_counter = '0;

  assign flit_valid = flit_out.valid;
  assign flit_data = flit_out.data;
  assign flit_parity = flit_out.parity;
  assign flit_last = flit_out.last;
  assign flit_out.ready = flit_ready;

  assign link.accept_messages = accept_messages;
  assign link.session_end = session_end;
  assign link.state = LINK_UP;
  assign link.tx_mode = TX_MODE_FLITS;
  assign link.tx_lanes = '0;
  assign link.rx_lanes = '0;
  assign link.tx_lane_enable = '1;
  assign link.local_param = '0;
  assign link.rx_enable = 1'b1;
  assign link.link_up = 1'b0;
  assign link.far_expected_seq = '0;
  assign link.retrain = 1'b0;

  always_comb begin
    config_regs = '0;
    config_regs.pause_timeout = pause_timeout;
  end

  always_comb begin
    other_fields = events;
    other_fields.ingress_drop = 1'b0;
    other_fields.ingress_abort = 1'b0;
  end
  assign ingress_drop  = events.ingress_drop;
  assign ingress_abort = events.ingress_abort;
  assign other_events  = |other_fields;

  um_msg_packer u_dut (
      .clk,
      .rst_n,
      .ingress,
      .credit,
      .flit_out,
      .link,
      .config_regs,
      .events
  );

endmodule
