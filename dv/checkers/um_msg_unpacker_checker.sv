// Assertions for the message unpacker: output handshakes, FIFOs, occupancy, credit, commits,
// release check
module um_msg_unpacker_checker
  import um_pkg::*;
  import um_unpack_pkg::*;
(
    input logic                                                       clk,
    input logic                                                       rst_n,
    // Outputs
    input logic         [     NUM_CLASSES-1:0]                        tvalid,
    input logic         [     NUM_CLASSES-1:0]                        tready,
    input logic         [     NUM_CLASSES-1:0][       BEAT_WIDTH-1:0] tdata,
    input logic         [     NUM_CLASSES-1:0][       KEEP_WIDTH-1:0] tkeep,
    input logic         [     NUM_CLASSES-1:0]                        tlast,
    // Release port
    input logic                                                       release_valid,
    input logic                                                       release_ready,
    input logic                                                       release_first,
    input logic                                                       release_last,
    input flit_header_t                                               release_header,
    // Occupancy and credit
    input logic         [     NUM_CLASSES-1:0][ROW_POINTER_WIDTH-1:0] rows_held,
    input logic         [     NUM_CLASSES-1:0][ROW_POINTER_WIDTH-1:0] read_pointer,
    input logic         [     NUM_CLASSES-1:0][ROW_POINTER_WIDTH-1:0] committed_end,
    input logic         [     NUM_CLASSES-1:0][ROW_POINTER_WIDTH-1:0] received_end,
    input logic         [     NUM_CLASSES-1:0][  ROW_COUNT_WIDTH-1:0] credit_rows,
    input logic         [     NUM_CLASSES-1:0][  ROW_COUNT_WIDTH-1:0] rows_available,
    input logic         [     NUM_CLASSES-1:0]                        row_consume,
    input fatal_cause_t                                               fatal,
    input logic                                                       session_end,
    input logic                                                       session_restart,
    input fatal_cause_t                                               block_fatal,
    input logic                                                       stopped,
    // FIFOs
    input logic         [                 2:0]                        beat_count,
    input logic         [BEAT_INDEX_WIDTH-1:0]                        beat_index,
    input logic                                                       beat_push,
    input logic                                                       beat_pop,
    input logic         [                 1:0]                        plan_count,
    input logic                                                       plan_push,
    input logic                                                       plan_pop,
    input logic                                                       plan_error,
    input logic         [                 1:0]                        queue_count,
    input logic         [                 1:0]                        queue_push,
    input logic                                                       queue_pop,
    input logic         [     NUM_CLASSES-1:0][                  2:0] egress_count,
    input logic         [     NUM_CLASSES-1:0][                  1:0] egress_push,
    input logic         [     NUM_CLASSES-1:0]                        head_poisoned,
    input logic                                                       uncorrectable,
    input logic                                                       parity_fault,
    input logic                                                       write_fault,
    // Router
    input logic                                                       piece_valid,
    input logic                                                       valid_a,
    input logic                                                       valid_b,
    input logic                                                       apply_a,
    input logic                                                       apply_b,
    input logic         [     CLASS_WIDTH-1:0]                        class_a,
    input close_e                                                     close_a,
    input logic         [     CLASS_WIDTH-1:0]                        class_b,
    input close_e                                                     close_b,
    input word_write_t  [                 1:0]                        push_entry,
    // Release check
    input logic                                                       verdict_pass,
    input logic                                                       verdict_fail,
    input logic                                                       check_failed,
    input logic         [  FLIT_TAG_WIDTH-1:0]                        write_flits_ahead,
    input logic                                                       write_commit,
    input logic         [  FLIT_TAG_WIDTH-1:0]                        judge_tag,
    // Walker
    input logic                                                       walker_out_valid,
    input logic         [  FLIT_TAG_WIDTH-1:0]                        walker_out_tag,
    input logic         [  FLIT_TAG_WIDTH-1:0]                        walker_walk_tag,
    // Discarded flit count
    input logic         [  FLIT_TAG_WIDTH-1:0]                        flits_unpassed,
    input logic         [                 2:0]                        receive_discarded
);

  localparam int unsigned BEAT_FIFO_DEPTH = 4;
  localparam int unsigned PLAN_FIFO_DEPTH = 2;
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned EGRESS_DEPTH = 4;
  localparam fatal_cause_t RECEIVE_SIDE_CAUSES = '{
      transmit_state: 1'b0,
      replay_stuck: 1'b0,
      default: 1'b1
  };

  logic [BEAT_INDEX_WIDTH-1:0] release_beat;
  logic [       SEQ_WIDTH-1:0] release_seq;
  logic                        release_taken;
  logic                        release_wrong;
  logic                        flit_wrong;

  assign release_taken = release_valid && release_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_beat <= '0;
      release_seq  <= '0;
    end else if (session_restart) begin
      release_beat <= '0;
      release_seq  <= '0;
    end else if (release_taken) begin
      release_beat <= release_beat + BEAT_INDEX_WIDTH'(1);
      if (release_beat == '0) begin
        release_seq <= release_seq + SEQ_WIDTH'(1);
      end
    end
  end

  // Released flits carry consecutive numbers from 0 in each session and are framed by their marks
  assign release_wrong = release_first != (release_beat == '0) ||
      release_last != (release_beat == '1) || (release_beat == '0 &&
      (release_header.seq != release_seq || release_header.flit_type != FLIT_PAYLOAD));

  always_ff @(posedge clk) begin
    if (release_taken) begin
      flit_wrong <= release_wrong || (release_beat != '0 && flit_wrong);
    end
  end

  // Checks start after a reset of two cycles
  logic reset_seen;
  logic checking;

  um_reset_seen u_reset_seen (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen),
      .checking(checking)
  );

  // Nothing leaves while in reset
  assert property (@(posedge clk) disable iff (!reset_seen)
      !rst_n |-> tvalid == '0 && !release_ready);

  // A flit with a wrong mark, number or type fails its verdict
  assert property (@(posedge clk) disable iff (!checking)
      release_taken && release_beat == '1 && (release_wrong || flit_wrong) && !session_restart
      |-> ##2 verdict_fail);

  // A plan that fails its parity is reported and never walked
  assert property (@(posedge clk) disable iff (!checking)
      plan_error && !session_end |=> fatal.receive_state);
  assert property (@(posedge clk) disable iff (!checking) plan_error |-> !plan_pop);

  // The walker's beat count follows the release framing
  assert property (@(posedge clk) disable iff (!checking)
      beat_index + BEAT_INDEX_WIDTH'(beat_count) == release_beat);

  // An uncorrectable row raises RECEIVE_STATE
  assert property (@(posedge clk) disable iff (!checking)
      uncorrectable && !session_end |=> fatal.receive_state);

  // Data parity: every word write passes it without an upset, and a failure raises RECEIVE_STATE
  assert property (@(posedge clk) disable iff (!checking) !write_fault);
  assert property (@(posedge clk) disable iff (!checking)
      parity_fault && !session_end |=> fatal.receive_state);

  // Receive-side causes stop decoding
  assert property (@(posedge clk) disable iff (!checking)
      (|(block_fatal & RECEIVE_SIDE_CAUSES)) && !session_restart |=> stopped);

  // Transmit-side causes alone do not
  logic         receive_cause_seen;
  fatal_cause_t fatal_before;
  logic         stop_allowed;

  always_ff @(posedge clk) begin
    receive_cause_seen <= |(block_fatal & RECEIVE_SIDE_CAUSES);
    fatal_before <= fatal;
  end

  assign stop_allowed = receive_cause_seen || |(fatal & ~fatal_before);
  assert property (@(posedge clk) disable iff (!checking) $rose(stopped) |-> stop_allowed);

  // A session restart leaves at most the plan of a flit that lost its tail
  assert property (@(posedge clk) disable iff (!checking)
      session_restart |-> beat_count == '0 && plan_count <= 2'(1) && !release_ready);

  // Fatal causes stay until the session ends
  for (genvar bit_index = 0; bit_index < $bits(fatal_cause_t); bit_index++) begin : g_fatal
    assert property (@(posedge clk) disable iff (!checking)
        fatal[bit_index] && !session_end |=> fatal[bit_index]);
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    // Output handshake
    assert property (@(posedge clk) disable iff (!checking)
        tvalid[c] && !tready[c] |=> tvalid[c] && $stable(
        tdata[c]
    ) && $stable(
        tkeep[c]
    ) && $stable(
        tlast[c]
    ));
    assert property (@(posedge clk) disable iff (!checking) tvalid[c] && !tlast[c] |-> tkeep[c] == '1);

    // A poisoned row is never offered
    assert property (@(posedge clk) disable iff (!checking) head_poisoned[c] |-> !tvalid[c]);

    // Buffer occupancy and pointers
    assert property (@(posedge clk) disable iff (!checking)
        rows_held[c] <= ROW_POINTER_WIDTH'(ROWS_PER_CLASS));
    assert property (@(posedge clk) disable iff (!checking)
        committed_end[c] - read_pointer[c] <= received_end[c] - read_pointer[c]);

    // Credit
    assert property (@(posedge clk) disable iff (!checking)
        credit_rows[c] <= ROW_COUNT_WIDTH'(ROWS_PER_CLASS));
    assert property (@(posedge clk) disable iff (!checking)
        9'(credit_rows[c]) + 9'(rows_held[c]) <= 9'(ROWS_PER_CLASS));
    assert property (@(posedge clk) disable iff (!checking)
        rows_available[c] <= ROW_COUNT_WIDTH'(ROWS_PER_CLASS));
    assert property (@(posedge clk) disable iff (!checking)
        row_consume[c] |-> rows_available[c] != '0);

    // Output FIFO
    assert property (@(posedge clk) disable iff (!checking)
        tvalid[c] && tready[c] |-> egress_count[c] != '0);
    assert property (@(posedge clk) disable iff (!checking)
        4'(egress_count[c]) + 4'(egress_push[c][0]) + 4'(egress_push[c][1]) -
        4'(tvalid[c] && tready[c]) <= 4'(EGRESS_DEPTH));
  end

  // Beat FIFO, plan FIFO and write queue
  assert property (@(posedge clk) disable iff (!checking) beat_pop |-> beat_count != '0);
  assert property (@(posedge clk) disable iff (!checking)
      beat_push |-> beat_count < 3'(BEAT_FIFO_DEPTH) || beat_pop);
  assert property (@(posedge clk) disable iff (!checking) plan_pop |-> plan_count != '0);
  assert property (@(posedge clk) disable iff (!checking)
      plan_push |-> plan_count < 2'(PLAN_FIFO_DEPTH) || plan_pop);
  assert property (@(posedge clk) disable iff (!checking) queue_pop |-> queue_count != '0);
  assert property (@(posedge clk) disable iff (!checking)
      4'(queue_count) + 4'(queue_push[0]) + 4'(queue_push[1]) - 4'(queue_pop) <=
      4'(QUEUE_DEPTH));
  assert property (@(posedge clk) disable iff (!checking) queue_push[1] |-> queue_push[0]);

  // Release check
  // Every flit is judged two cycles after its last beat is taken, until one fails
  assert property (@(posedge clk) disable iff (!checking)
      release_valid && release_ready && release_beat == '1 && !session_restart |-> ##2
      verdict_pass || verdict_fail || check_failed);
  assert property (@(posedge clk) disable iff (!checking) !(verdict_pass && verdict_fail));

  // A failed verdict raises RECEIVE_STATE, and nothing passes until the restart
  assert property (@(posedge clk) disable iff (!checking)
      verdict_fail && !session_end |=> fatal.receive_state);
  assert property (@(posedge clk) disable iff (!checking) check_failed |-> !verdict_pass);

  // Until a verdict fails, a commit reaches the RAM only from the flit being judged or the one
  // before it, which the single waiting commit per class relies on
  assert property (@(posedge clk) disable iff (!checking)
      write_commit && !check_failed |->
      write_flits_ahead == '0 || write_flits_ahead == '1);

  // Discarded flits: at most the judged flit and the next one wait for a verdict, and a count
  // leaves in the cycle after a stopped cycle or a session restart
  assert property (@(posedge clk) disable iff (!checking) flits_unpassed <= FLIT_TAG_WIDTH'(2));
  assert property (@(posedge clk) disable iff (!checking)
      !stopped && !session_restart |=> receive_discarded == '0);
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> receive_discarded == '0);

  // The walker's oldest flit is the judged one, the one before or the one after it, until a
  // verdict fails. A flit that has passed and is still in the walker at the first stopped cycle
  // counts then, with the unpassed flits and a flit whose beat 0 is taken in that cycle.
  logic [FLIT_TAG_WIDTH-1:0] walker_tag;
  logic                      passed_in_walker;
  logic [               2:0] first_stop_count;
  logic [               2:0] first_stop_expected;
  logic                      stopped_seen;

  assign walker_tag = walker_out_valid ? walker_out_tag : walker_walk_tag;
  assign passed_in_walker = judge_tag - walker_tag == FLIT_TAG_WIDTH'(1);
  assign first_stop_count = 3'(flits_unpassed) + 3'(release_taken && release_beat == '0) +
      3'(passed_in_walker);

  always_ff @(posedge clk) begin
    stopped_seen <= rst_n && stopped;
    first_stop_expected <= first_stop_count;
  end

  assert property (@(posedge clk) disable iff (!checking)
      !check_failed |-> judge_tag - walker_tag != FLIT_TAG_WIDTH'(2));
  assert property (@(posedge clk) disable iff (!checking)
      stopped && !stopped_seen |=> receive_discarded == first_stop_expected);

  // Two pieces of one class in a cycle: the walker sends a pause and the rest of its message as
  // one piece, so the first ends or aborts its message, and the second goes ahead with it only
  // when it runs on past the window
  assert property (@(posedge clk) disable iff (!checking)
      piece_valid && valid_a && valid_b && class_a == class_b |->
      close_a == CLOSE_END || close_a == CLOSE_ABORT);
  assert property (@(posedge clk) disable iff (!checking)
      apply_a && apply_b && class_a == class_b |-> close_b == CLOSE_NONE);

  // A commit comes only from an ending record of its class
  for (genvar port = 0; port < 2; port++) begin : g_commit
    assert property (@(posedge clk) disable iff (!checking)
        queue_push[port] && push_entry[port].commit |->
        (apply_a && class_a == push_entry[port].msg_class && close_a == CLOSE_END) ||
        (apply_b && class_b == push_entry[port].msg_class && close_b == CLOSE_END));
  end

endmodule

bind um_msg_unpacker um_msg_unpacker_checker u_um_msg_unpacker_checker (
    .clk,
    .rst_n,
    .tvalid(egress.tvalid),
    .tready(egress.tready),
    .tdata(egress.tdata),
    .tkeep(egress.tkeep),
    .tlast(egress.tlast),
    .release_valid(release_in.valid),
    .release_ready(release_in.ready),
    .release_first(release_in.first),
    .release_last(release_in.last),
    .release_header(release_in.data[$bits(flit_header_t)-1:0]),
    .rows_held(rows_held),
    .read_pointer(read_pointer),
    .committed_end(u_buffer.committed_end),
    .received_end(received_end),
    .credit_rows(credit_rows),
    .rows_available(credit.rows_available),
    .row_consume(credit.row_consume),
    .fatal(alarm.fatal),
    .session_end(link.session_end),
    .session_restart(session_restart),
    .block_fatal(block_fatal),
    .stopped(stopped),
    .beat_count(u_walker.beat_count),
    .beat_index(u_walker.beat_index),
    .beat_push(u_walker.beat_push),
    .beat_pop(u_walker.beat_pop),
    .plan_count(u_parser.plan_count),
    .plan_push(u_parser.classified_valid),
    .plan_pop(u_parser.plan_pop),
    .plan_error(u_parser.error),
    .queue_count(u_buffer.queue_count),
    .queue_push(u_buffer.push_valid),
    .queue_pop(u_buffer.write_valid),
    .egress_count(u_buffer.egress_count),
    .egress_push(u_buffer.egress_push),
    .head_poisoned(u_buffer.head_poisoned),
    .uncorrectable(u_buffer.uncorrectable),
    .parity_fault(u_buffer.parity_fault),
    .write_fault(u_buffer.write_fault),
    .piece_valid(u_router.in_valid),
    .valid_a(u_router.in_piece_a.valid),
    .valid_b(u_router.in_piece_b.valid),
    .apply_a(u_router.apply_a),
    .apply_b(u_router.apply_b),
    .class_a(u_router.in_piece_a.msg_class),
    .close_a(u_router.in_piece_a.close),
    .class_b(u_router.in_piece_b.msg_class),
    .close_b(u_router.in_piece_b.close),
    .push_entry(u_router.push_entry),
    .verdict_pass(verdict_pass),
    .verdict_fail(verdict_fail),
    .check_failed(check_failed),
    .write_flits_ahead(u_buffer.write_flits_ahead),
    .write_commit(u_buffer.write_valid && u_buffer.write_head.commit),
    .judge_tag(judge_tag),
    .walker_out_valid(u_walker.out_valid),
    .walker_out_tag(u_walker.out_flit_tag),
    .walker_walk_tag(u_walker.walk.flit_tag),
    .flits_unpassed(flits_unpassed),
    .receive_discarded(events.receive_discarded)
);
