// Helper invariants for the induction of the replayed data: where the followed flit's words are
module um_retry_data_lemmas
  import um_pkg::*;
#(
    parameter int unsigned SEQ_BITS = 4,
    parameter int unsigned RETRY_FLITS = 4,
    parameter int unsigned FLIT_BEATS = 2,
    parameter logic [BEAT_WIDTH-1:0] DATA_MASK = '1,
    localparam int unsigned SLOT_BITS = (RETRY_FLITS > 1) ? $clog2(RETRY_FLITS) : 1,
    localparam int unsigned WORD_WIDTH = 2 * BEAT_WIDTH,
    localparam int unsigned RING_WORDS = 4,
    localparam int unsigned RING_BITS = 2
) (
    input logic clk,
    input logic rst_n,

    // Window
    input logic [SEQ_BITS-1:0] oldest_seq,
    input logic [SEQ_BITS-1:0] next_seq,
    input logic [SEQ_BITS-1:0] window_count,

    // Data ghost of the property module
    input logic                  write_open,
    input logic [  SEQ_BITS-1:0] track_seq,
    input logic                  track_writing,
    input logic                  track_complete,
    input logic                  track_crc_due,
    input logic                  track_streamed,
    input logic                  stream_crc_due,
    input logic [BEAT_WIDTH-1:0] track_data    [FLIT_BEATS],
    input logic [BEAT_WIDTH-1:0] stream_expect [FLIT_BEATS],

    // Retry buffer and its RAM
    input logic [  SEQ_BITS-1:0] write_seq,
    input logic [BEAT_WIDTH-1:0] even_beat,
    input logic                  tail_push,
    input logic                  tail_valid,
    input logic                  tail_crc_in,
    input logic [ SLOT_BITS-1:0] tail_address,
    input logic [WORD_WIDTH-1:0] tail_data,
    input logic [WORD_WIDTH-1:0] memory           [RETRY_FLITS],
    input logic [WORD_WIDTH-1:0] stored_data,
    input logic [WORD_WIDTH-1:0] ram_read_data,
    input logic [WORD_WIDTH-1:0] ring_data        [ RING_WORDS],
    input logic [RING_WORDS-1:0] ring_filled,
    input logic [ RING_BITS-1:0] ring_head,
    input logic                  stream_active,
    input logic [  SEQ_BITS-1:0] stream_seq,
    input logic                  stream_issued,
    input logic [  SEQ_BITS-1:0] prefetch_seq,
    input logic                  prefetch_issued,
    input logic                  issued_valid,
    input logic                  issued_prefetch,
    input logic                  arriving_valid,
    input logic                  arriving_prefetch
);

  // A flit is one RAM word here, as in the proof and in the unit test cases that run the twins
  if (FLIT_BEATS != 2) begin : g_bad_beats
    $error("um_retry_data_lemmas: written for 2 beats per flit");
  end

  localparam logic [WORD_WIDTH-1:0] WORD_MASK = {DATA_MASK, DATA_MASK};

  // Number of the waiting last word
  // The buffer keeps only its address, and a new flit's first beat may move write_seq on while
  // the word still waits behind stream reads.
  logic [SEQ_BITS-1:0] tail_seq;

  always_ff @(posedge clk) begin
    if (tail_push) begin
      tail_seq <= write_seq;
    end
  end

  logic [ SLOT_BITS-1:0] track_slot;
  logic [WORD_WIDTH-1:0] track_word;
  logic [WORD_WIDTH-1:0] expect_word;
  logic                  track_in_window;
  logic                  tail_tracked;
  logic                  prefetch_tracked;
  logic [ RING_BITS-1:0] prefetch_entry;

  assign track_slot = SLOT_BITS'(track_seq);
  assign track_word = {track_data[1], track_data[0]};
  assign expect_word = {stream_expect[1], stream_expect[0]};
  assign track_in_window = (track_seq - oldest_seq) < window_count;
  assign tail_tracked = tail_valid && tail_seq == track_seq;
  assign prefetch_tracked = prefetch_issued && prefetch_seq == track_seq && track_complete;
  assign prefetch_entry = RING_BITS'(ring_head + RING_BITS'(stream_active));

  function automatic logic same(input logic [WORD_WIDTH-1:0] left,
                                input logic [WORD_WIDTH-1:0] right);
    return ((left ^ right) & WORD_MASK) == '0;
  endfunction

  // Writer and waiting last word
  // A number inside the window was written whole in this session. The last word of N - 1 waits
  // until the next flit's last beat at most, or it belongs to a session that has ended.
  logic track_written;
  logic writing_tracked;
  logic even_holds_track;
  logic tail_latest;
  logic tail_holds_track;
  logic crc_for_tracked_tail;

  assign track_written = !track_in_window || (track_complete && !track_writing);
  assign writing_tracked = track_writing == (write_open && write_seq == track_seq);
  assign even_holds_track = !track_writing || ((even_beat ^ track_data[0]) & DATA_MASK) == '0;
  assign tail_latest = !tail_valid || (tail_address == SLOT_BITS'(tail_seq)
      && (tail_seq == next_seq - 1'b1 || window_count == '0));
  assign tail_holds_track = !tail_tracked || track_writing || same(tail_data, track_word);
  assign crc_for_tracked_tail = (!track_crc_due || (tail_tracked && !tail_crc_in))
      && !stream_crc_due;

  // Store and reads of the followed flit
  // While its number is offered the prefetched word is that flit's, and a started stream keeps
  // its own copy even after the number has left the window.
  logic memory_holds_track;
  logic issued_holds_track;
  logic arriving_holds_track;
  logic streamed_placed;
  logic memory_holds_stream;
  logic issued_holds_stream;
  logic arriving_holds_stream;
  logic [RING_WORDS-1:0] ring_holds_track;

  assign memory_holds_track = !(track_complete && track_in_window) || tail_tracked || same(
      memory[track_slot], track_word
  );
  assign issued_holds_track = !(issued_valid && issued_prefetch && prefetch_tracked) || same(
      stored_data, track_word
  );
  assign arriving_holds_track = !(arriving_valid && arriving_prefetch && prefetch_tracked) || same(
      ram_read_data, track_word
  );
  assign streamed_placed = !track_streamed || (stream_active && stream_seq == track_seq);
  assign memory_holds_stream = !(track_streamed && !stream_issued) || (same(
      memory[track_slot], expect_word
  ) && !(tail_valid && tail_address == track_slot));
  assign issued_holds_stream = !(issued_valid && !issued_prefetch && track_streamed) || same(
      stored_data, expect_word
  );
  assign arriving_holds_stream = !(arriving_valid && !arriving_prefetch && track_streamed) || same(
      ram_read_data, expect_word
  );

  always_comb begin
    for (int entry = 0; entry < RING_WORDS; entry++) begin
      ring_holds_track[entry] = !ring_filled[entry]
          || (!(RING_BITS'(entry) == ring_head && track_streamed)
          || same(ring_data[entry], expect_word)) &&
          (!(RING_BITS'(entry) == prefetch_entry && prefetch_tracked) ||
           same(ring_data[entry], track_word));
    end
  end

`ifdef UM_FORMAL

  lemma_track_written :
  assert property (@(posedge clk) !rst_n || track_written);

  lemma_writing_tracked :
  assert property (@(posedge clk) !rst_n || writing_tracked);

  lemma_even_holds_track :
  assert property (@(posedge clk) !rst_n || even_holds_track);

  lemma_tail_latest :
  assert property (@(posedge clk) !rst_n || tail_latest);

  lemma_tail_holds_track :
  assert property (@(posedge clk) !rst_n || tail_holds_track);

  lemma_crc_for_tracked_tail :
  assert property (@(posedge clk) !rst_n || crc_for_tracked_tail);

  lemma_memory_holds_track :
  assert property (@(posedge clk) !rst_n || memory_holds_track);

  lemma_issued_holds_track :
  assert property (@(posedge clk) !rst_n || issued_holds_track);

  lemma_arriving_holds_track :
  assert property (@(posedge clk) !rst_n || arriving_holds_track);

  lemma_streamed_placed :
  assert property (@(posedge clk) !rst_n || streamed_placed);

  lemma_memory_holds_stream :
  assert property (@(posedge clk) !rst_n || memory_holds_stream);

  lemma_issued_holds_stream :
  assert property (@(posedge clk) !rst_n || issued_holds_stream);

  lemma_arriving_holds_stream :
  assert property (@(posedge clk) !rst_n || arriving_holds_stream);

  for (genvar entry = 0; entry < RING_WORDS; entry++) begin : g_entry
    lemma_ring_holds_track :
    assert property (@(posedge clk) !rst_n || ring_holds_track[entry]);
  end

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

  lemma_track_written :
  assert property (@(posedge clk) disable iff (!checking) track_written);

  lemma_writing_tracked :
  assert property (@(posedge clk) disable iff (!checking) writing_tracked);

  lemma_even_holds_track :
  assert property (@(posedge clk) disable iff (!checking) even_holds_track);

  lemma_tail_latest :
  assert property (@(posedge clk) disable iff (!checking) tail_latest);

  lemma_tail_holds_track :
  assert property (@(posedge clk) disable iff (!checking) tail_holds_track);

  lemma_crc_for_tracked_tail :
  assert property (@(posedge clk) disable iff (!checking) crc_for_tracked_tail);

  lemma_memory_holds_track :
  assert property (@(posedge clk) disable iff (!checking) memory_holds_track);

  lemma_issued_holds_track :
  assert property (@(posedge clk) disable iff (!checking) issued_holds_track);

  lemma_arriving_holds_track :
  assert property (@(posedge clk) disable iff (!checking) arriving_holds_track);

  lemma_streamed_placed :
  assert property (@(posedge clk) disable iff (!checking) streamed_placed);

  lemma_memory_holds_stream :
  assert property (@(posedge clk) disable iff (!checking) memory_holds_stream);

  lemma_issued_holds_stream :
  assert property (@(posedge clk) disable iff (!checking) issued_holds_stream);

  lemma_arriving_holds_stream :
  assert property (@(posedge clk) disable iff (!checking) arriving_holds_stream);

  for (genvar entry = 0; entry < RING_WORDS; entry++) begin : g_entry
    lemma_ring_holds_track :
    assert property (@(posedge clk) disable iff (!checking) ring_holds_track[entry]);
  end

`endif

endmodule
