// Assertions on the receive lane aligner, bound into every um_rx_aligner
module um_rx_aligner_checker
  import um_pkg::*;
#(
    localparam int unsigned SKEW_WIDTH = $clog2(MAX_SKEW_CYCLES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic beat_valid,
    input logic beat_first,
    input logic beat_last,
    input logic deliver,
    input logic slot_active,
    input logic [BLOCK_COUNTER_WIDTH-1:0] aligned_position,
    input logic [NUM_LANES-1:0] active,
    input logic [NUM_LANES-1:0] aligned_block,
    input logic [NUM_LANES-1:0][SKEW_WIDTH-1:0] delay,
    input logic [NUM_LANES-1:0] locked,
    input logic [NUM_LANES-1:0] block_miss
);

  localparam int unsigned MAX_BEAT_GAP = 4;

  logic [3:0] beats;
  logic in_flit;
  int unsigned gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats   <= '0;
      in_flit <= 1'b0;
      gap     <= 0;
    end else begin
      if (beat_valid) begin
        beats   <= beat_last ? 4'd0 : beats + 4'd1;
        in_flit <= !beat_last;
        gap     <= 0;
      end else begin
        gap <= gap + 1;
      end
    end
  end

  // Checks start after a reset of two cycles
  /* verilator lint_off UNUSEDSIGNAL */
  logic reset_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic checking;

  um_reset_seen u_reset_seen (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen),
      .checking(checking)
  );

  // Flit framing
  first_on_beat_zero :
  assert property (@(posedge clk) disable iff (!checking) beat_valid |-> beat_first == (beats == '0))
  else $error("first does not mark beat 0");

  last_on_beat_seven :
  assert property (@(posedge clk) disable iff (!checking) beat_valid |-> beat_last == (beats == 4'd7))
  else $error("last does not mark beat 7");

  whole_flit :
  assert property (@(posedge clk) disable iff (!checking) in_flit |-> gap < MAX_BEAT_GAP)
  else $error("flit delivery stalled after its first beat");

  // Deskew history
  for (genvar p = 0; p < NUM_LANES; p++) begin : g_lane
    delay_in_range :
    assert property (@(posedge clk) disable iff (!checking) delay[p] <= SKEW_WIDTH'(MAX_SKEW_CYCLES))
    else $error("lane %0d deskew delay beyond the history", p);

    // Delays follow the active set one cycle later
    idle_lane_undelayed :
    assert property (@(posedge clk) disable iff (!checking) !$past(active[p]) |-> delay[p] == '0)
    else $error("lane %0d outside the active set has a deskew delay", p);

    blocks_line_up :
    assert property (@(posedge clk) disable iff (!checking)
        deliver && active[p] && aligned_position == '0 |-> aligned_block[p])
    else $error("lane %0d block is not aligned with the slot-0 lane", p);

    miss_only_locked :
    assert property (@(posedge clk) disable iff (!checking) block_miss[p] |-> locked[p])
    else $error("block miss on unlocked lane %0d", p);
  end

  slot_needs_position :
  assert property (@(posedge clk) disable iff (!checking) slot_active |-> aligned_position != '0)
  else $error("flit slot over an alignment block");

endmodule

bind um_rx_aligner um_rx_aligner_checker u_um_rx_aligner_checker (
    .clk,
    .rst_n,
    .beat_valid(beat_out.valid),
    .beat_first(beat_out.first),
    .beat_last (beat_out.last),
    .deliver,
    .slot_active,
    .aligned_position,
    .active,
    .aligned_block,
    .delay,
    .locked,
    .block_miss
);
