// Assertions on one class's output FIFO: ring order, stage handshake and the stop
module um_output_fifo_checker
  import um_unpack_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned INDEX_WIDTH = 2,
    parameter int unsigned COUNT_WIDTH = 3
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          land_valid,
    input logic                          land_two,
    input logic        [INDEX_WIDTH-1:0] land_slot,
    input logic                          out_valid,
    input logic                          out_ready,
    input egress_row_t                   out_row,
    input logic        [INDEX_WIDTH-1:0] head,
    input logic        [COUNT_WIDTH-1:0] count,
    input logic                          moved,
    input logic                          stage_load,
    input logic                          head_fault,
    input logic                          stopped
);

  logic reset_seen;
  logic checking;

  um_reset_seen u_reset_seen (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen),
      .checking(checking)
  );

  // Rows land in order behind the rows held, and never over one
  a_land_behind :
  assert property (@(posedge clk) disable iff (!checking)
      land_valid |-> land_slot == head + INDEX_WIDTH'(count));
  a_land_room :
  assert property (@(posedge clk) disable iff (!checking)
      4'(count) + 4'(land_valid) + 4'(land_valid && land_two) + 4'(out_valid) <= 4'(DEPTH));

  // The stage holds its row until it is taken
  a_stage_holds :
  assert property (@(posedge clk) disable iff (!checking)
      out_valid && !out_ready |=> out_valid && $stable(
      out_row
  ));
  a_valid_from_move :
  assert property (@(posedge clk) disable iff (!checking) $rose(out_valid) |-> $past(moved));
  a_move_loads :
  assert property (@(posedge clk) disable iff (!checking) moved |-> stage_load);

  // A row that cannot be corrected never leaves the ring, and the class stops in front of it
  a_uncorrectable_stays :
  assert property (@(posedge clk) disable iff (!checking) head_fault |-> !moved);
  a_stop_holds :
  assert property (@(posedge clk) disable iff (!checking) stopped |=> stopped && !out_valid);

endmodule

bind um_output_fifo um_output_fifo_checker #(
    .DEPTH(DEPTH),
    .INDEX_WIDTH(INDEX_WIDTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_checker (
    .clk,
    .rst_n,
    .land_valid,
    .land_two,
    .land_slot,
    .out_valid,
    .out_ready,
    .out_row,
    .head (state.head),
    .count(state.count),
    .moved,
    .stage_load,
    .head_fault,
    .stopped
);
