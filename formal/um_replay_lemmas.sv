// Helper invariants of the replay proofs that tie the bound checker's bookkeeping to the unit
module um_replay_lemmas #(
    parameter int unsigned SEQ_BITS = 4,
    parameter int unsigned RETRY_FLITS = 4,
    parameter int unsigned FLIT_BEATS = 2,
    localparam int unsigned SLOT_BITS = (RETRY_FLITS > 1) ? $clog2(RETRY_FLITS) : 1,
    localparam int unsigned BEAT_BITS = (FLIT_BEATS > 1) ? $clog2(FLIT_BEATS) : 1,
    localparam int unsigned RING_BITS = 2
) (
    input logic clk,
    input logic rst_n,

    // Controller
    input logic [SEQ_BITS-1:0] next_seq,
    input logic [SEQ_BITS-1:0] oldest_seq,
    input logic [SEQ_BITS-1:0] window_count,
    input logic                write_open,
    input logic                write_abandoned,

    // Retry buffer
    input logic [ SEQ_BITS-1:0] write_seq,
    input logic [BEAT_BITS-1:0] write_beat,
    input logic                 tail_valid,
    input logic [SLOT_BITS-1:0] tail_address,
    input logic                 stream_active,
    input logic                 stream_issued,
    input logic                 issued_valid,
    input logic [RING_BITS-1:0] issued_index,
    input logic [RING_BITS-1:0] ring_head,

    // Replay checker
    input logic [    BEAT_BITS:0]      checker_write_beats,
    input logic [RETRY_FLITS-1:0]      checker_filling,
    input logic [RETRY_FLITS-1:0][1:0] checker_abandoned
);

  // A flit is one RAM word here, as in the proof and in the unit test cases that run the twins
  if (FLIT_BEATS != 2) begin : g_bad_beats
    $error("um_replay_lemmas: written for 2 beats per flit");
  end

  logic [SLOT_BITS-1:0] next_slot;
  logic [SLOT_BITS-1:0] last_written_slot;
  logic [SLOT_BITS-1:0] write_slot;
  logic                 tail_in_window;

  assign next_slot = SLOT_BITS'(next_seq);
  assign last_written_slot = SLOT_BITS'(next_seq - 1'b1);
  assign write_slot = SLOT_BITS'(write_seq);
  assign tail_in_window = SEQ_BITS'(SLOT_BITS'(tail_address - SLOT_BITS'(oldest_seq)))
      < window_count;

  // Fill bookkeeping
  // Every slot counts the flit being written and the waiting last word, filled or abandoned. A
  // filling slot holds the flit being written to N or the last word of N - 1, and an abandoned
  // flit being written means the session end has cleared every fill.
  logic                   beats_counted;
  logic [RETRY_FLITS-1:0] fill_counted;
  logic [RETRY_FLITS-1:0] filling_placed;
  logic                   writer_filling;
  logic                   tail_outside_window;

  assign beats_counted = checker_write_beats == (BEAT_BITS + 1)'(write_beat);

  always_comb begin
    for (int slot = 0; slot < RETRY_FLITS; slot++) begin
      fill_counted[slot] = 2'(checker_filling[slot]) + checker_abandoned[slot]
          == 2'(write_open && write_slot == SLOT_BITS'(slot))
          + 2'(tail_valid && tail_address == SLOT_BITS'(slot));
      filling_placed[slot] = !checker_filling[slot]
          || (write_open && !write_abandoned && next_slot == SLOT_BITS'(slot))
          || (tail_valid && tail_address == SLOT_BITS'(slot)
          && last_written_slot == SLOT_BITS'(slot));
    end
  end

  assign writer_filling = !write_open
      || (write_abandoned ? checker_filling == '0 : checker_filling[write_slot]);
  assign tail_outside_window = !tail_valid || !tail_in_window
      || (tail_address == last_written_slot && checker_filling[tail_address]);

  // Stream
  // The sequencer sees an offer only once its word was read, so a started stream has its word
  // on the way and never reads.
  logic stream_word_taken;

  assign stream_word_taken = !stream_active
      || (stream_issued && !(issued_valid && issued_index == ring_head));

`ifdef UM_FORMAL

  lemma_beats_counted :
  assert property (@(posedge clk) !rst_n || beats_counted);

  for (genvar slot = 0; slot < RETRY_FLITS; slot++) begin : g_slot
    lemma_fill_counted :
    assert property (@(posedge clk) !rst_n || fill_counted[slot]);

    lemma_filling_placed :
    assert property (@(posedge clk) !rst_n || filling_placed[slot]);
  end

  lemma_writer_filling :
  assert property (@(posedge clk) !rst_n || writer_filling);

  lemma_tail_outside_window :
  assert property (@(posedge clk) !rst_n || tail_outside_window);

  lemma_stream_word_taken :
  assert property (@(posedge clk) !rst_n || stream_word_taken);

`else

  // Twins start with the first reset, as in the property module
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen;

  lemma_beats_counted :
  assert property (@(posedge clk) disable iff (!checking) beats_counted);

  for (genvar slot = 0; slot < RETRY_FLITS; slot++) begin : g_slot
    lemma_fill_counted :
    assert property (@(posedge clk) disable iff (!checking) fill_counted[slot]);

    lemma_filling_placed :
    assert property (@(posedge clk) disable iff (!checking) filling_placed[slot]);
  end

  lemma_writer_filling :
  assert property (@(posedge clk) disable iff (!checking) writer_filling);

  lemma_tail_outside_window :
  assert property (@(posedge clk) disable iff (!checking) tail_outside_window);

  lemma_stream_word_taken :
  assert property (@(posedge clk) disable iff (!checking) stream_word_taken);

`endif

endmodule

bind um_replay um_replay_lemmas #(
    .SEQ_BITS   (SEQ_BITS),
    .RETRY_FLITS(RETRY_FLITS),
    .FLIT_BEATS (FLIT_BEATS)
) u_replay_lemmas (
    .clk,
    .rst_n,
    .next_seq(next_seq),
    .oldest_seq(oldest_seq),
    .window_count(window_count),
    .write_open(u_controller.write_open),
    .write_abandoned(u_controller.write_abandoned),
    .write_seq(u_buffer.write_seq),
    .write_beat(u_buffer.write_beat),
    .tail_valid(u_buffer.tail_valid),
    .tail_address(u_buffer.tail_address),
    .stream_active(u_buffer.stream_active),
    .stream_issued(u_buffer.stream_issued),
    .issued_valid(u_buffer.issued_valid),
    .issued_index(u_buffer.issued_index),
    .ring_head(u_buffer.ring_head),
    .checker_write_beats(u_replay_checker.write_beats),
    .checker_filling(u_replay_checker.filling),
    .checker_abandoned(u_replay_checker.abandoned)
);
