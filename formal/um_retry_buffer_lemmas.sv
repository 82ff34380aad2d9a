// Helper invariants of the retry buffer's ring and waiting last word for the replay proofs
module um_retry_buffer_lemmas #(
    parameter  int unsigned FLIT_BEATS = 2,
    localparam int unsigned BEAT_BITS  = (FLIT_BEATS > 1) ? $clog2(FLIT_BEATS) : 1,
    localparam int unsigned RING_WORDS = 4,
    localparam int unsigned RING_BITS  = 2
) (
    input logic clk,
    input logic rst_n,

    // Write side
    input logic       write_crc_valid,
    input logic [1:0] write_count,
    input logic       tail_valid,
    input logic       tail_crc_in,

    // Stream, prefetch and ring
    input logic                  stream_active,
    input logic [ BEAT_BITS-1:0] stream_beat,
    input logic                  stream_issued,
    input logic                  prefetch_issued,
    input logic [ RING_BITS-1:0] ring_head,
    input logic [ RING_BITS-1:0] ring_tail,
    input logic [   RING_BITS:0] ring_reserved,
    input logic [RING_WORDS-1:0] ring_filled,
    input logic                  issued_valid,
    input logic                  issued_prefetch,
    input logic [ RING_BITS-1:0] issued_index,
    input logic                  arriving_valid,
    input logic                  arriving_prefetch,
    input logic [ RING_BITS-1:0] arriving_index
);

  // A flit is one RAM word here, as in the proofs and in the unit test cases that run the twins,
  // and the proof tops deliver the CRC in the cycle after the last beat
  if (FLIT_BEATS != 2) begin : g_bad_beats
    $error("um_retry_buffer_lemmas: written for 2 beats per flit");
  end

  // Write side
  // Every word is a last word, so the write buffer stays empty, and a waiting word without its
  // CRC meets it in this cycle.
  logic write_side_settled;

  assign write_side_settled = write_count == '0 && write_crc_valid == (tail_valid && !tail_crc_in);

  // Ring
  // The stream's word, once read, is at the head and the prefetched word follows it. Each
  // reserved entry is filled, landing or issued, and a read in flight is the youngest. A
  // stream reads only a word it has not taken over from the prefetch, and never while a word
  // is prefetched.
  logic                  ring_counted;
  logic [RING_WORDS-1:0] entry_placed;
  logic                  issued_youngest;
  logic                  arriving_kind;
  logic                  beat_landed;

  assign ring_counted = ring_reserved
      == (RING_BITS + 1)'(stream_active && stream_issued) + (RING_BITS + 1)'(prefetch_issued)
      && ring_tail == RING_BITS'(ring_head + RING_BITS'(ring_reserved))
      && !(stream_active && !stream_issued && prefetch_issued);

  always_comb begin
    for (int offset = 0; offset < RING_WORDS; offset++) begin
      logic [RING_BITS-1:0] entry;
      entry = RING_BITS'(ring_head + RING_BITS'(offset));
      entry_placed[offset] = 2'(ring_filled[entry]) + 2'(arriving_valid && arriving_index == entry)
          + 2'(issued_valid && issued_index == entry)
          == ((offset < 32'(ring_reserved)) ? 2'd1 : 2'd0);
    end
  end

  assign issued_youngest = !issued_valid
      || (issued_index == RING_BITS'(ring_tail - 1'b1) && (issued_prefetch ? prefetch_issued
      : (stream_active && stream_issued && issued_index == ring_head && !prefetch_issued)));
  assign arriving_kind = !arriving_valid
      || (arriving_prefetch == !(stream_active && stream_issued && arriving_index == ring_head)
      && (!arriving_prefetch || (!issued_valid && prefetch_issued)));
  assign beat_landed = !(stream_active && stream_beat != '0) || ring_filled[ring_head];

`ifdef UM_FORMAL

  lemma_write_side_settled :
  assert property (@(posedge clk) !rst_n || write_side_settled);

  lemma_ring_counted :
  assert property (@(posedge clk) !rst_n || ring_counted);

  for (genvar offset = 0; offset < RING_WORDS; offset++) begin : g_entry
    lemma_entry_placed :
    assert property (@(posedge clk) !rst_n || entry_placed[offset]);
  end

  lemma_issued_youngest :
  assert property (@(posedge clk) !rst_n || issued_youngest);

  lemma_arriving_kind :
  assert property (@(posedge clk) !rst_n || arriving_kind);

  lemma_beat_landed :
  assert property (@(posedge clk) !rst_n || beat_landed);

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

  lemma_write_side_settled :
  assert property (@(posedge clk) disable iff (!checking) write_side_settled);

  lemma_ring_counted :
  assert property (@(posedge clk) disable iff (!checking) ring_counted);

  for (genvar offset = 0; offset < RING_WORDS; offset++) begin : g_entry
    lemma_entry_placed :
    assert property (@(posedge clk) disable iff (!checking) entry_placed[offset]);
  end

  lemma_issued_youngest :
  assert property (@(posedge clk) disable iff (!checking) issued_youngest);

  lemma_arriving_kind :
  assert property (@(posedge clk) disable iff (!checking) arriving_kind);

  lemma_beat_landed :
  assert property (@(posedge clk) disable iff (!checking) beat_landed);

`endif

endmodule

bind um_retry_buffer um_retry_buffer_lemmas #(
    .FLIT_BEATS(FLIT_BEATS)
) u_buffer_lemmas (
    .clk,
    .rst_n,
    .write_crc_valid,
    .write_count,
    .tail_valid,
    .tail_crc_in,
    .stream_active,
    .stream_beat,
    .stream_issued,
    .prefetch_issued,
    .ring_head,
    .ring_tail,
    .ring_reserved,
    .ring_filled,
    .issued_valid,
    .issued_prefetch,
    .issued_index,
    .arriving_valid,
    .arriving_prefetch,
    .arriving_index
);
