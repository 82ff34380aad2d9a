// NAK marks and the queue of selective NAKs, one slot per number in the window from E.
// A NAK marks its number, queues it and stamps the time. A sweep visits one slot a cycle
// and flags stamps older than 1,024 cycles, so the 11-bit stamp difference never wraps
// while it is still read.
module um_nak_tracker
  import um_pkg::*;
  import um_rx_check_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  window_t       nak_mask,
    input  window_t       drop_mask,
    input  window_t       unqueue_mask,
    input  slot_t         expected_slot,
    input  logic    [9:0] round_trip,
    output window_t       marked,
    output window_t       pending,
    output logic          expected_nak_aged
);

  localparam logic [STAMP_WIDTH-1:0] AGE_LIMIT = STAMP_WIDTH'(1) << (STAMP_WIDTH - 1);

  logic    [STAMP_WIDTH-1:0] now;
  logic    [STAMP_WIDTH-1:0] stamp             [WINDOW];
  window_t                   aged;
  slot_t                     sweep_slot;
  logic    [STAMP_WIDTH-1:0] sweep_age;
  logic    [STAMP_WIDTH-1:0] expected_age;
  logic    [STAMP_WIDTH-1:0] round_trip_cycles;

  // Marks and queue. A drop wins over a new NAK, and a new NAK over a dequeue.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked  <= '0;
      pending <= '0;
    end else begin
      marked  <= (marked | nak_mask) & ~drop_mask;
      pending <= ((pending & ~unqueue_mask) | nak_mask) & ~drop_mask;
    end
  end

  // Time stamps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < WINDOW; slot++) begin
      if (nak_mask[slot]) stamp[slot] <= now;
    end
  end

  // Age sweep
  assign sweep_slot = now[SLOT_WIDTH-1:0];
  assign sweep_age  = now - stamp[sweep_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aged <= '0;
    end else begin
      for (int unsigned slot = 0; slot < WINDOW; slot++) begin
        if (nak_mask[slot]) begin
          aged[slot] <= 1'b0;
        end else if (slot_t'(slot) == sweep_slot && sweep_age >= AGE_LIMIT) begin
          aged[slot] <= 1'b1;
        end
      end
    end
  end

  // E's NAK is at least one round trip old; a round trip of zero counts as one
  assign round_trip_cycles = (round_trip == '0) ? STAMP_WIDTH'(1) : STAMP_WIDTH'(round_trip);
  assign expected_age = now - stamp[expected_slot];
  assign expected_nak_aged = marked[expected_slot] &&
      (aged[expected_slot] || expected_age >= round_trip_cycles);

endmodule
