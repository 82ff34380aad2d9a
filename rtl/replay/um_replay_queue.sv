// Selective replay queue and replay marks, one bit each per retry slot.
// The oldest queued flit of the window is found by rotating the queue to start at A and taking
// the lowest set bit. A replayed slot is marked with the cycle of its replay, and a background
// sweep clears one old mark per cycle so that the stamps never alias after the counter wraps.
module um_replay_queue
  import um_pkg::*;
#(
    parameter int unsigned SEQ_BITS = SEQ_WIDTH,
    parameter int unsigned RETRY_FLITS = RETRY_DEPTH,
    localparam int unsigned SLOT_BITS = (RETRY_FLITS > 1) ? $clog2(RETRY_FLITS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Window
    input logic [SEQ_BITS-1:0] oldest_seq,
    input logic [SEQ_BITS-1:0] outstanding,

    // Round trip in cycles, at least one
    input logic [9:0] round_trip,

    // Lookup for a received selective NAK
    input  logic [SEQ_BITS-1:0] lookup_seq,
    output logic                lookup_queued,
    output logic                lookup_recent,

    // Updates
    input logic                queue_set,
    input logic [SEQ_BITS-1:0] queue_set_seq,
    input logic                queue_clear,
    input logic [SEQ_BITS-1:0] queue_clear_seq,
    input logic                queue_clear_all,
    input logic                mark_set,
    input logic [SEQ_BITS-1:0] mark_set_seq,
    input logic                mark_clear_all,
    input logic                slot_reuse,
    input logic [SEQ_BITS-1:0] slot_reuse_seq,

    // Oldest queued flit inside the window
    output logic                first_valid,
    output logic [SEQ_BITS-1:0] first_seq,

    // Queue and marks as flops, for the checker
    output logic [RETRY_FLITS-1:0] queued,
    output logic [RETRY_FLITS-1:0] marked
);

  // A stamp must outlive the longest round trip plus one full sweep of the slots
  localparam int unsigned STAMP_BITS = $clog2(1024 + RETRY_FLITS);

  logic [   STAMP_BITS-1:0] now;
  logic [   STAMP_BITS-1:0] stamp        [RETRY_FLITS];
  logic [    SLOT_BITS-1:0] sweep_slot;
  logic                     sweep_clear;
  logic [2*RETRY_FLITS-1:0] queued_twice;
  logic [  RETRY_FLITS-1:0] rotated;
  logic [    SLOT_BITS-1:0] first_offset;
  logic                     first_found;
  logic [   STAMP_BITS-1:0] young_first;
  logic [   STAMP_BITS-1:0] young_end;
  logic [   STAMP_BITS-1:0] lookup_stamp;
  logic                     lookup_young;

  // The slot is the low bits of the number
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SLOT_BITS-1:0] slot_of(input logic [SEQ_BITS-1:0] seq);
    return SLOT_BITS'(seq);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic young(input logic [STAMP_BITS-1:0] stamp_value,
                                 input logic [STAMP_BITS-1:0] time_now, input logic [9:0] limit);
    logic [STAMP_BITS-1:0] age;
    age = time_now - stamp_value;
    return age < STAMP_BITS'(limit);
  endfunction

  // Time and sweep
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now        <= '0;
      sweep_slot <= '0;
    end else begin
      now        <= now + 1'b1;
      sweep_slot <= sweep_slot + 1'b1;
    end
  end

  assign sweep_clear = marked[sweep_slot] & ~young(stamp[sweep_slot], now, round_trip);

  // Lookup
  // A young stamp lies from now - round_trip + 1 to now. Both ends come from the counter and the
  // configuration, so the received number only selects a stamp for two compares, with no
  // subtraction behind the selection.
  assign young_first = now - STAMP_BITS'(round_trip) + 1'b1;
  assign young_end = now + 1'b1;
  assign lookup_queued = queued[slot_of(lookup_seq)];

  assign lookup_stamp = stamp[slot_of(lookup_seq)];
  assign lookup_young = (young_first > young_end)
      ? (lookup_stamp >= young_first) || (lookup_stamp < young_end)
      : (lookup_stamp >= young_first) && (lookup_stamp < young_end);
  assign lookup_recent = marked[slot_of(lookup_seq)] & lookup_young;

  // Queue bits
  always_ff @(posedge clk) begin
    if (!rst_n || queue_clear_all) begin
      queued <= '0;
    end else begin
      if (queue_clear) begin
        queued[slot_of(queue_clear_seq)] <= 1'b0;
      end
      if (slot_reuse) begin
        queued[slot_of(slot_reuse_seq)] <= 1'b0;
      end
      if (queue_set) begin
        queued[slot_of(queue_set_seq)] <= 1'b1;
      end
    end
  end

  // Marks and stamps
  always_ff @(posedge clk) begin
    if (!rst_n || mark_clear_all) begin
      marked <= '0;
    end else begin
      if (sweep_clear) begin
        marked[sweep_slot] <= 1'b0;
      end
      if (slot_reuse) begin
        marked[slot_of(slot_reuse_seq)] <= 1'b0;
      end
      if (mark_set) begin
        marked[slot_of(mark_set_seq)] <= 1'b1;
      end
    end
  end

  // Stamps are read only where their mark is set
  always_ff @(posedge clk) begin
    if (mark_set) begin
      stamp[slot_of(mark_set_seq)] <= now;
    end
  end

  // Oldest queued flit: rotate so that bit 0 is slot A, then take the lowest set bit
  assign queued_twice = {queued, queued};
  assign rotated = queued_twice[(SLOT_BITS+1)'(slot_of(oldest_seq))+:RETRY_FLITS];

  always_comb begin
    first_offset = '0;
    first_found  = 1'b0;
    for (int bit_index = RETRY_FLITS - 1; bit_index >= 0; bit_index--) begin
      if (rotated[bit_index]) begin
        first_offset = SLOT_BITS'(bit_index);
        first_found  = 1'b1;
      end
    end
  end

  assign first_valid = first_found & (SEQ_BITS'(first_offset) < outstanding);
  assign first_seq   = oldest_seq + SEQ_BITS'(first_offset);

endmodule
