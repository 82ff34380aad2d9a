// Assertions on the FEC encoder and lane distributor, bound into every um_tx_lanes
module um_tx_lanes_checker
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic in_first,
    input logic in_last,
    input logic [BEAT_WIDTH-1:0] in_data,
    input logic slot_start,
    input logic flit_mode,
    input logic beat_start,
    input logic [BLOCK_COUNTER_WIDTH-1:0] position,
    input logic [NUM_LANES-1:0][LANE_WIDTH-1:0] phy_tx_data,
    input logic [NUM_LANES-1:0] phy_tx_idle
);

  localparam logic [BLOCK_COUNTER_WIDTH-1:0] LAST_POSITION = BLOCK_COUNTER_WIDTH'(BLOCK_PERIOD - 1);

  logic take;
  logic [3:0] beats_taken;
  logic block_out;
  int unsigned hole_count;
  int unsigned since_block[NUM_LANES];
  logic [NUM_LANES-1:0] block_seen;

  assign take = in_valid && in_ready;

  // Beats of the flit in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_taken <= '0;
      hole_count  <= 0;
    end else begin
      if (take) begin
        beats_taken <= in_last ? 4'd0 : beats_taken + 4'd1;
      end
      if (slot_start && flit_mode && !in_valid) begin
        hole_count <= hole_count + 1;
      end
    end
  end

  // Alignment block on the lanes this cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_out <= 1'b0;
    end else begin
      block_out <= position == '0;
    end
  end

  // Spacing of the blocks on every lane that stays on
  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_LANES; p++) begin
      if (!rst_n || phy_tx_idle[p]) begin
        block_seen[p]  <= 1'b0;
        since_block[p] <= 0;
      end else if (block_out) begin
        block_seen[p]  <= 1'b1;
        since_block[p] <= 1;
      end else begin
        since_block[p] <= since_block[p] + 1;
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

  // Handshake. The lanes act on the mode one cycle late, so a slot that starts in the first
  // cycle after the link leaves the flit modes has no beat.
  no_hole :
  assert property (@(posedge clk) disable iff (!checking) slot_start && flit_mode |-> in_valid)
  else $error("flit slot started with no beat from the sequencer");

  first_at_slot_start :
  assert property (@(posedge clk) disable iff (!checking) slot_start && in_valid |-> in_first)
  else $error("beat taken at a slot start is not a first beat");

  beat_within_flit :
  assert property (@(posedge clk) disable iff (!checking) beat_start |-> in_valid && !in_first)
  else $error("beat missing or out of order inside a flit");

  last_on_eighth_beat :
  assert property (@(posedge clk) disable iff (!checking) take |-> in_last == (beats_taken == 4'd7))
  else $error("last does not mark beat 7");

  ready_only_in_slots :
  assert property (@(posedge clk) disable iff (!checking) in_ready |-> slot_start || beat_start)
  else $error("ready outside a beat slot");

  middle_beat_held :
  assert property (@(posedge clk) disable iff (!checking)
      in_valid && !in_ready && !in_first |=> in_valid && $stable(
      in_data
  ) && $stable(
      in_last
  ))
  else $error("beat inside a flit dropped before it was taken");

  // Block timing
  position_steps :
  assert property (@(posedge clk) disable iff (!checking) 1'b1 |=> position == (($past(
      position
  ) == LAST_POSITION) ? '0 : $past(
      position
  ) + 1'b1))
  else $error("block position counter skipped");

  for (genvar p = 0; p < NUM_LANES; p++) begin : g_lane
    idle_lane_quiet :
    assert property (@(posedge clk) disable iff (!checking) phy_tx_idle[p] |-> phy_tx_data[p] == '0)
    else $error("idle lane %0d carries data", p);

    block_contents :
    assert property (@(posedge clk) disable iff (!checking) block_out && !phy_tx_idle[p] |->
        phy_tx_data[p][23:0] == BLOCK_MARKER && phy_tx_data[p][25:24] == 2'(p) &&
        phy_tx_data[p][55:45] == '0)
    else $error("alignment block on lane %0d is malformed", p);

    block_period :
    assert property (@(posedge clk) disable iff (!checking)
        block_out && !phy_tx_idle[p] && block_seen[p] |-> since_block[p] == BLOCK_PERIOD)
    else $error("lane %0d blocks are not %0d cycles apart", p, BLOCK_PERIOD);
  end

endmodule

bind um_tx_lanes um_tx_lanes_checker u_um_tx_lanes_checker (
    .clk,
    .rst_n,
    .in_valid(beat_in.valid),
    .in_ready(beat_in.ready),
    .in_first(beat_in.first),
    .in_last (beat_in.last),
    .in_data (beat_in.data),
    .slot_start,
    .flit_mode,
    .beat_start,
    .position,
    .phy_tx_data,
    .phy_tx_idle
);
