// Assertions on the crossing FIFO: user rules, true occupancy, data order and the pointer copies
module um_async_fifo_checker #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned COUNT_WIDTH = $clog2(DEPTH) + 1
) (
    input logic                                    write_clk,
    input logic                                    write_zero,
    input logic                                    write_enable,
    input logic [      WIDTH-1:0]                  write_data,
    input logic                                    write_full,
    input logic [COUNT_WIDTH-1:0]                  write_free,
    input logic                                    read_clk,
    input logic                                    read_zero,
    input logic                                    read_enable,
    input logic                                    read_empty,
    input logic [      WIDTH-1:0]                  read_data,
    input logic [            2:0][COUNT_WIDTH-1:0] write_copy,
    input logic [            2:0][COUNT_WIDTH-1:0] read_copy,
    input logic [COUNT_WIDTH-1:0]                  write_gray,
    input logic [COUNT_WIDTH-1:0]                  read_gray,
    input logic [COUNT_WIDTH-1:0]                  write_binary,
    input logic [COUNT_WIDTH-1:0]                  read_binary
);

  localparam int unsigned RING = 2 * DEPTH;

  // A test that flips pointer or synchronizer flops runs with +um_async_fifo_upsets, which turns
  // off the checks on single copies. Every other check stays on.
  bit upsets_injected;

  initial begin
    upsets_injected = $test$plusargs("um_async_fifo_upsets");
  end

  // Edges at 0 ps are not counted, because Verilator can clock this checker at its first settle
  // and not the FIFO (see um_reset_seen)
  function automatic logic counted_edge();
    return $realtime > 0.0;
  endfunction

  // Ghost of each side
  // A side is fresh from its zero until it next moves, so its zero then changes nothing. A zero
  // of a side that was not fresh starts an epoch, and the occupancy is known when the latest
  // epoch started while the other side was fresh. The FIFO has no reset, so the ghost starts
  // from its declared values.
  /* verilator lint_off PROCASSINIT */
  logic                    write_started = 1'b0;
  logic                    write_fresh = 1'b0;
  logic                    write_paired = 1'b0;
  realtime                 write_epoch = 0.0;
  int unsigned             write_serial = 0;
  logic        [WIDTH-1:0] written              [RING];

  logic                    read_started = 1'b0;
  logic                    read_fresh = 1'b0;
  logic                    read_paired = 1'b0;
  realtime                 read_epoch = 0.0;
  int unsigned             read_serial = 0;
  // Reads judged against the true occupancy, which a test can check to see that the checks ran
  int unsigned             checked_reads = 0;
  /* verilator lint_on PROCASSINIT */

  logic                    known;
  int unsigned             occupancy;
  logic        [WIDTH-1:0] expected_data;
  logic                    write_move;
  logic                    read_move;

  assign write_move = write_enable && !write_zero;
  assign read_move  = read_enable && !read_zero;

  always_ff @(posedge write_clk) begin
    if (counted_edge() && write_zero) begin
      if (!write_fresh) begin
        write_epoch  <= $realtime;
        write_paired <= read_fresh;
      end
      write_started <= 1'b1;
      write_fresh   <= 1'b1;
      write_serial  <= 0;
    end else if (counted_edge() && write_enable) begin
      write_fresh                <= 1'b0;
      written[write_serial%RING] <= write_data;
      write_serial               <= write_serial + 1;
    end
  end

  always_ff @(posedge read_clk) begin
    if (counted_edge() && read_zero) begin
      if (!read_fresh) begin
        read_epoch  <= $realtime;
        read_paired <= write_fresh;
      end
      read_started <= 1'b1;
      read_fresh   <= 1'b1;
      read_serial  <= 0;
    end else if (counted_edge() && read_enable) begin
      read_fresh  <= 1'b0;
      read_serial <= read_serial + 1;
      if (known) begin
        checked_reads <= checked_reads + 1;
      end
    end
  end

  always_comb begin
    known = 1'b0;
    if (write_started && read_started) begin
      if (write_epoch > read_epoch) begin
        known = write_paired;
      end else if (read_epoch > write_epoch) begin
        known = read_paired;
      end else begin
        // Both sides zeroed in the same instant, so both pointers are zero
        known = 1'b1;
      end
    end
  end

  assign occupancy = write_serial - read_serial;
  assign expected_data = written[read_serial%RING];

  // User rules
  a_write_not_full :
  assert property (@(posedge write_clk) disable iff (!counted_edge()) write_enable |-> !write_full);
  a_write_zero_alone :
  assert property (@(posedge write_clk) disable iff (!counted_edge()) write_zero |-> !write_enable);
  a_read_not_empty :
  assert property (@(posedge read_clk) disable iff (!counted_edge()) read_enable |-> !read_empty);
  a_read_zero_alone :
  assert property (@(posedge read_clk) disable iff (!counted_edge()) read_zero |-> !read_enable);

  // True occupancy
  // A side's full, free and empty outputs are judged only when it moves, because while a flush
  // settles they may show a pointer of the other side from before its zero. The four properties
  // of the proof carry the same names, and the proof follows one entry where a_read_data checks
  // every read.
  a_write_room :
  assert property (@(posedge write_clk) known && write_move |-> occupancy < DEPTH);
  a_free_not_promised :
  assert property (@(posedge write_clk) known && write_move |->
      write_free <= COUNT_WIDTH'(DEPTH - occupancy));
  a_read_filled :
  assert property (@(posedge read_clk) known && read_move |-> occupancy != 0);
  a_read_data :
  assert property (@(posedge read_clk) known && read_move |-> read_data == expected_data);
  a_occupancy_range :
  assert property (@(posedge write_clk) known |-> occupancy <= DEPTH);
  a_pointers_match :
  assert property (@(posedge write_clk) known |->
      write_binary - read_binary == COUNT_WIDTH'(occupancy));

  // Gray steps
  // Each pointer changes by at most one bit per edge, except in the edge after its zero.
  a_write_one_step :
  assert property (@(posedge write_clk) write_started && !write_zero |=> $countones(
      write_gray ^ $past(write_gray)
  ) <= 1);
  a_read_one_step :
  assert property (@(posedge read_clk) read_started && !read_zero |=> $countones(
      read_gray ^ $past(read_gray)
  ) <= 1);

  for (genvar copy = 0; copy < 3; copy++) begin : g_copy
    logic [COUNT_WIDTH-1:0] write_value;
    logic [COUNT_WIDTH-1:0] read_value;

    assign write_value = write_copy[copy];
    assign read_value  = read_copy[copy];

    a_write_copy_one_step :
    assert property (@(posedge write_clk) disable iff (upsets_injected)
        write_started && !write_zero |=> $countones(
        write_value ^ $past(write_value)
    ) <= 1);
    a_read_copy_one_step :
    assert property (@(posedge read_clk) disable iff (upsets_injected)
        read_started && !read_zero |=> $countones(
        read_value ^ $past(read_value)
    ) <= 1);
  end

  // Copies agree
  a_write_copies_agree :
  assert property (@(posedge write_clk) disable iff (upsets_injected)
      write_started |-> write_copy[0] == write_copy[1] && write_copy[1] == write_copy[2]);
  a_read_copies_agree :
  assert property (@(posedge read_clk) disable iff (upsets_injected)
      read_started |-> read_copy[0] == read_copy[1] && read_copy[1] == read_copy[2]);

  // Corners
  c_full_known :
  cover property (@(posedge write_clk) known && write_full);
  c_read_after_wrap :
  cover property (@(posedge read_clk) known && read_move && read_serial >= 2 * DEPTH);

endmodule

bind um_async_fifo um_async_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_checker (
    .write_clk,
    .write_zero,
    .write_enable,
    .write_data,
    .write_full,
    .write_free,
    .read_clk,
    .read_zero,
    .read_enable,
    .read_empty,
    .read_data,
    .write_copy,
    .read_copy,
    .write_gray,
    .read_gray,
    .write_binary,
    .read_binary
);
