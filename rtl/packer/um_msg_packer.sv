// Message packer: packs the four classes' AXI4-Stream messages into payload flits.
// Every class has its own ingress with a two-beat skid buffer, the arbiter plans
// each cycle's window and records, and the flit buffer builds whole flits before
// handing them to the sequencer. At a session end everything held is discarded
// and the messages lost with it are counted as ingress drops.
module um_msg_packer
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,
    um_axis_bank_if.sink ingress,
    um_credit_if.packer credit,
    um_flit_if.source flit_out,
    um_link_status_if.consumer link,
    // Only the pause time-out is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input um_config_t config_regs,
    /* verilator lint_on UNUSEDSIGNAL */
    output um_events_t events
);
  import um_packer_pkg::*;

  localparam int unsigned PENDING_WIDTH = 8;

  logic                                                            flush;
  logic       [       NUM_CLASSES-1:0][1:0]                        entry_valid;
  beat_info_t [       NUM_CLASSES-1:0][1:0]                        entry_info;
  logic       [       NUM_CLASSES-1:0][1:0][       BEAT_WIDTH-1:0] entry_data;
  logic       [       NUM_CLASSES-1:0][1:0][BEAT_PARITY_WIDTH-1:0] entry_parity;
  logic       [       NUM_CLASSES-1:0][1:0]                        pop_count;
  logic                                                            flush_q;
  logic                                                            ending;
  logic       [       NUM_CLASSES-1:0]                             drop_event;
  logic       [       NUM_CLASSES-1:0]                             abort_event;
  logic       [       NUM_CLASSES-1:0]                             message_taken;
  logic       [       NUM_CLASSES-1:0]                             message_cancelled;
  logic       [       NUM_CLASSES-1:0]                             framing_fault;
  logic                                                            ingress_fault;
  plan_t                                                           plan;
  logic       [                   1:0]                             buffer_full;
  logic                                                            present_buffer;
  logic       [  BEAT_INDEX_WIDTH-1:0]                             present_beat;
  logic                                                            flit_taken;
  logic       [RECORD_COUNT_WIDTH-1:0]                             taken_message_ends;

  logic       [     PENDING_WIDTH-1:0]                             in_flight_q;
  logic       [     PENDING_WIDTH-1:0]                             in_flight_next;
  logic       [     PENDING_WIDTH-1:0]                             drops_pending_q;
  logic       [     PENDING_WIDTH-1:0]                             drops_pending_next;
  logic       [     PENDING_WIDTH-1:0]                             aborts_pending_q;
  logic       [     PENDING_WIDTH-1:0]                             aborts_pending_next;

  assign flush = link.session_end;

  // Ingress per class
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_ingress
    um_packer_ingress u_ingress (
        .clk,
        .rst_n,
        .accept           (link.accept_messages),
        .flush,
        .s_tvalid         (ingress.tvalid[c]),
        .s_tready         (ingress.tready[c]),
        .s_tdata          (ingress.tdata[c]),
        .s_tkeep          (ingress.tkeep[c]),
        .s_tlast          (ingress.tlast[c]),
        .rows_available   (credit.rows_available[c]),
        .row_consume      (credit.row_consume[c]),
        .entry_valid      (entry_valid[c]),
        .entry_info       (entry_info[c]),
        .entry_data       (entry_data[c]),
        .entry_parity     (entry_parity[c]),
        .pop_count        (pop_count[c]),
        .drop_event       (drop_event[c]),
        .abort_event      (abort_event[c]),
        .message_taken    (message_taken[c]),
        .message_cancelled(message_cancelled[c]),
        .framing_fault    (framing_fault[c])
    );
  end

  assign ingress_fault = |framing_fault;

  um_packer_arbiter u_arbiter (
      .clk,
      .rst_n,
      .flush,
      .pause_timeout(config_regs.pause_timeout),
      .entry_valid,
      .entry_info,
      .pop_count,
      .buffer_full,
      .present_buffer,
      .present_beat,
      .plan
  );

  um_packer_flit_buffer u_flit_buffer (
      .clk,
      .rst_n,
      .flush,
      .plan,
      .ingress_fault,
      .entry_data,
      .entry_parity,
      .buffer_full,
      .present_buffer,
      .present_beat,
      .flit_taken,
      .taken_message_ends,
      .out_valid (flit_out.valid),
      .out_ready (flit_out.ready),
      .out_data  (flit_out.data),
      .out_parity(flit_out.parity),
      .out_last  (flit_out.last)
  );

  // Messages held in the packer, dropped as a whole at a session end. A beat taken in the
  // session-end cycle is checked one cycle later, so its message is counted in the next cycle.
  assign ending = flush | flush_q;

  always_comb begin
    in_flight_next = in_flight_q;
    drops_pending_next = drops_pending_q - PENDING_WIDTH'(drops_pending_q != '0);
    aborts_pending_next = aborts_pending_q - PENDING_WIDTH'(aborts_pending_q != '0);
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      in_flight_next = in_flight_next + PENDING_WIDTH'(message_taken[c])
          - PENDING_WIDTH'(message_cancelled[c]);
      drops_pending_next = drops_pending_next + PENDING_WIDTH'(drop_event[c]);
      aborts_pending_next = aborts_pending_next + PENDING_WIDTH'(abort_event[c]);
    end
    if (flit_taken) begin
      in_flight_next = in_flight_next - PENDING_WIDTH'(taken_message_ends);
    end
    if (ending) begin
      drops_pending_next = drops_pending_next + in_flight_next;
      in_flight_next = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_q      <= '0;
      drops_pending_q  <= '0;
      aborts_pending_q <= '0;
      flush_q          <= 1'b0;
    end else begin
      in_flight_q      <= in_flight_next;
      drops_pending_q  <= drops_pending_next;
      aborts_pending_q <= aborts_pending_next;
      flush_q          <= flush;
    end
  end

  // Events
  always_comb begin
    events               = '0;
    events.ingress_drop  = drops_pending_q != '0;
    events.ingress_abort = aborts_pending_q != '0;
  end

endmodule
