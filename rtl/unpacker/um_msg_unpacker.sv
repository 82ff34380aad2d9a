// Message unpacker and credit manager.
// Released payload flits are decoded segment by segment: the directory parser turns each
// flit's records into a plan, the walker cuts the beats into pieces of one segment each, the
// router assembles them into rows per class and the receive message buffer delivers committed
// messages on the four outputs. A receive-side fatal error of the block stops decoding and drops
// the open messages until the session ends, and a session end takes effect once the beats already
// released have been decoded. A flit that lost its tail is dropped at the session end. A second CRC over
// every released flit holds back the commits of its messages until the flit has passed, and a
// mismatch is a fatal error.
module um_msg_unpacker
  import um_pkg::*;
  import um_unpack_pkg::*;
(
    input logic clk,
    input logic rst_n,
    um_release_if.sink release_in,
    um_axis_bank_if.source egress,
    um_credit_if.manager credit,
    um_rx_lc_if.credit rx_lc,
    um_alarm_if.unpacker alarm,
    um_link_status_if.consumer link,
    input fatal_cause_t block_fatal,
    /* verilator lint_off UNUSEDSIGNAL */
    // No register setting applies to the unpacker
    input um_config_t config_regs,
    /* verilator lint_on UNUSEDSIGNAL */
    output um_events_t events
);

  localparam int unsigned BEAT_FIFO_DEPTH = 4;
  localparam int unsigned MAX_PLANS_OUTSTANDING = 3;
  localparam int unsigned KEEP_BYTES_PER_DWORD = 4;

  typedef struct packed {
    logic         session_pending;
    fatal_cause_t fatal_cause;
    logic         stopped;
  } control_t;

  control_t                                                 control;
  control_t                                                 control_next;
  logic                                                     release_taken;
  logic                                                     session_pending;
  logic                                                     session_restart;
  logic                                                     stopped;
  fatal_cause_t                                             fatal_cause;
  fatal_cause_t                                             router_error;
  logic                                                     credit_overflow;
  logic                                                     buffer_uncorrectable;
  fatal_cause_t                                             new_error;
  fatal_cause_t                                             receive_fatal;

  // Release check
  logic                                                     verdict_pass;
  logic                                                     verdict_fail;
  logic         [FLIT_TAG_WIDTH-1:0]                        judge_tag;
  logic                                                     check_failed;
  logic                                                     check_idle;
  logic                                                     flit_start;
  logic                                                     plan_error;
  logic                                                     writes_drained;
  logic         [FLIT_TAG_WIDTH-1:0]                        piece_flit_tag;
  logic         [FLIT_TAG_WIDTH-1:0]                        walker_flit_tag;

  // Parser and walker
  flit_plan_t                                               plan;
  logic                                                     plan_valid;
  logic                                                     plan_pop;
  logic         [               2:0]                        plans_outstanding;
  logic                                                     parser_drained;
  logic         [               2:0]                        beat_count;
  logic                                                     walker_drained;
  logic                                                     piece_valid;
  logic         [    BEAT_WIDTH-1:0]                        piece_window;
  piece_t                                                   piece_a;
  piece_t                                                   piece_b;
  logic                                                     piece_malformed;
  logic                                                     piece_no_message;
  logic                                                     accept_all;
  logic                                                     accept_a_only;

  // Router and buffer
  logic         [   NUM_CLASSES-1:0][                  1:0] rows_opened;
  logic         [   NUM_CLASSES-1:0][ROW_POINTER_WIDTH-1:0] received_end;
  logic         [   NUM_CLASSES-1:0][ROW_POINTER_WIDTH-1:0] read_pointer;
  logic         [   NUM_CLASSES-1:0][ROW_POINTER_WIDTH-1:0] committed_end;
  logic         [   NUM_CLASSES-1:0][ROW_POINTER_WIDTH-1:0] rows_held;
  logic         [   NUM_CLASSES-1:0][  ROW_COUNT_WIDTH-1:0] credit_rows;
  logic                                                     queue_has_room;
  logic         [               1:0]                        push_valid;
  word_write_t  [               1:0]                        push_entry;
  logic         [   NUM_CLASSES-1:0]                        out_valid;
  logic         [   NUM_CLASSES-1:0]                        out_ready;
  egress_row_t  [   NUM_CLASSES-1:0]                        out_row;

  // Session end waits for the released beats to be decoded
  // The hold buffer is empty at the session end, so no more beats will come. A flit that is
  // still open here stopped without its last beat, and the walker drops it. The router takes its
  // rows back to the committed ends at the restart, so every word and verdict must be in first.
  assign session_restart = session_pending && walker_drained && parser_drained &&
      writes_drained && check_idle;

  // Release port
  // The release check and the walker count the beats of each flit themselves, and the release
  // check only checks the first and last marks, so a wrong mark cannot add or lose a plan.
  assign release_in.ready = rst_n && beat_count < 3'(BEAT_FIFO_DEPTH) &&
      plans_outstanding < 3'(MAX_PLANS_OUTSTANDING) && !session_restart;
  assign release_taken = release_in.valid && release_in.ready;

  um_release_check u_release_check (
      .clk,
      .rst_n,
      .beat_valid  (release_taken),
      .beat_data   (release_in.data),
      .beat_first  (release_in.first),
      .beat_last   (release_in.last),
      .record_count(release_in.record_count),
      .directory   (release_in.directory),
      .decode_error(plan_error),
      .restart     (session_restart),
      .flit_start,
      .verdict_pass,
      .verdict_fail,
      .judge_tag,
      .failed      (check_failed),
      .idle        (check_idle)
  );

  um_directory_parser u_parser (
      .clk,
      .rst_n,
      .capture(flit_start),
      .record_count(release_in.record_count),
      .directory(release_in.directory),
      .clear_open_segment(session_restart),
      .stopped,
      .plan_pop,
      .plan,
      .plan_valid,
      .error(plan_error),
      .plans_outstanding,
      .drained(parser_drained)
  );

  // Data parity
  logic [BEAT_PARITY_WIDTH-1:0] piece_window_parity;
  logic buffer_parity_fault;

  um_segment_walker u_walker (
      .clk,
      .rst_n,
      .beat_push(release_taken),
      .beat_data(release_in.data),
      .beat_count,
      .plan,
      .plan_valid,
      .plan_pop,
      .stopped,
      .drop_flit(session_restart),
      .out_valid(piece_valid),
      .out_window(piece_window),
      .out_window_parity(piece_window_parity),
      .out_piece_a(piece_a),
      .out_piece_b(piece_b),
      .out_malformed(piece_malformed),
      .out_no_message(piece_no_message),
      .out_flit_tag(piece_flit_tag),
      .oldest_flit_tag(walker_flit_tag),
      .accept_all,
      .accept_a_only,
      .drained(walker_drained)
  );

  um_unpack_router u_router (
      .clk,
      .rst_n,
      .in_valid(piece_valid),
      .in_window(piece_window),
      .in_window_parity(piece_window_parity),
      .in_piece_a(piece_a),
      .in_piece_b(piece_b),
      .in_malformed(piece_malformed),
      .in_no_message(piece_no_message),
      .in_flit_tag(piece_flit_tag),
      .accept_all,
      .accept_a_only,
      .stopped,
      .drop_open(stopped || session_restart),
      .session_restart,
      .committed_end,
      .credit_rows,
      .rows_opened,
      .received_end,
      .error(router_error),
      .queue_has_room,
      .push_valid,
      .push_entry
  );

  um_rx_message_buffer u_buffer (
      .clk,
      .rst_n,
      .push_valid,
      .push_entry,
      .queue_has_room,
      .writes_drained,
      .verdict_pass,
      .verdict_fail,
      .judge_tag,
      .check_failed,
      .session_restart,
      .committed_end,
      .read_pointer,
      .out_valid,
      .out_ready,
      .out_row,
      .uncorrectable(buffer_uncorrectable),
      .parity_fault (buffer_parity_fault)
  );

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      rows_held[c] = received_end[c] - read_pointer[c];
    end
  end

  um_credit_manager u_credit_manager (
      .clk,
      .rst_n,
      .session_end(link.session_end),
      .session_restart,
      .rows_opened,
      .rows_held,
      .credit_rows,
      .grant_counter(credit.grant_counter),
      .link_control_valid(rx_lc.valid),
      .link_control_credit(rx_lc.link_ctrl.credit),
      .row_consume(credit.row_consume),
      .rows_available(credit.rows_available),
      .credit_overflow
  );

  // Fatal errors
  // A row that the receive buffer cannot correct, data that fails its parity, a flit that fails
  // the release check or a plan that fails its parity has lost data after the flit was
  // acknowledged, so each is reported as a receive state fault.
  always_comb begin
    new_error = router_error;
    new_error.credit_overflow = credit_overflow;
    new_error.receive_state = buffer_uncorrectable || buffer_parity_fault || verdict_fail ||
        plan_error;
  end

  // Receive-side causes only
  // TRANSMIT_STATE and REPLAY_STUCK leave the receive path sound, and the flits still to be
  // released may already be acknowledged, so we keep decoding them up to the session end.
  always_comb begin
    receive_fatal = block_fatal;
    receive_fatal.transmit_state = 1'b0;
    receive_fatal.replay_stuck = 1'b0;
  end

  // Session and error state
  // A false stop or restart would drop messages without a cause, and a false cause stops the
  // link, so these flags sit in one vote register.
  always_comb begin
    control_next.session_pending = session_pending;
    if (link.session_end) begin
      control_next.session_pending = 1'b1;
    end else if (session_restart) begin
      control_next.session_pending = 1'b0;
    end

    control_next.fatal_cause = link.session_end ? '0 : fatal_cause | new_error;

    control_next.stopped = stopped;
    if (session_restart) begin
      control_next.stopped = 1'b0;
    end else if (|new_error || |receive_fatal) begin
      control_next.stopped = 1'b1;
    end
  end

  um_vote_reg #(
      .WIDTH($bits(control_t))
  ) u_control (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (control_next),
      .q   (control)
  );

  assign session_pending = control.session_pending;
  assign fatal_cause = control.fatal_cause;
  assign stopped = control.stopped;

  assign alarm.fatal = fatal_cause;

  // Outputs
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      egress.tvalid[c] = rst_n && out_valid[c];
      out_ready[c] = rst_n && egress.tready[c];
      egress.tdata[c] = out_row[c].data;
      egress.tlast[c] = out_row[c].meta.last;
      if (out_row[c].meta.dwords == '0) begin
        egress.tkeep[c] = '1;
      end else begin
        egress.tkeep[c] = KEEP_WIDTH'((64'(1) << (KEEP_BYTES_PER_DWORD * out_row[c].meta.dwords)) - 1);
      end
    end
  end

  // Flits lost to a receive-side stop
  // A flit released and not yet passed when decoding stops or the session restarts is counted
  // then, and a flit that starts while stopped at once. A flit that has passed but still has
  // beats or a piece in the walker is counted in the first stopped cycle too, because the stop
  // drops them. The walker is never two flits off the judge tag, so the two-bit tags compare
  // without ambiguity. The count is statistics only, so it keeps one copy like the register
  // counters. The events leave through a flop, because the release port's valid reaches the count
  // through flit_start, and a path from an input port to an output port gets only what the
  // neighbours on both sides leave of the period.
  logic       [FLIT_TAG_WIDTH-1:0] flits_unpassed;
  logic                            stopped_before;
  logic                            passed_flit_in_walker;
  um_events_t                      events_next;

  always_ff @(posedge clk) begin
    if (!rst_n || stopped || session_restart) begin
      flits_unpassed <= '0;
    end else begin
      flits_unpassed <= flits_unpassed + FLIT_TAG_WIDTH'(flit_start) -
          FLIT_TAG_WIDTH'(verdict_pass);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped_before <= 1'b0;
    end else begin
      stopped_before <= stopped;
    end
  end

  assign passed_flit_in_walker = judge_tag == walker_flit_tag + FLIT_TAG_WIDTH'(1);

  always_comb begin
    events_next = '0;
    events_next.receive_discarded = (stopped || session_restart) ? 3'(flits_unpassed) : 3'd0;
    events_next.receive_discarded += 3'(stopped && flit_start);
    events_next.receive_discarded += 3'(stopped && !stopped_before && passed_flit_in_walker);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= events_next;
    end
  end

endmodule
