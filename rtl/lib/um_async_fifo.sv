// Asynchronous FIFO with flop storage between a write clock and a read clock. Each side keeps its
// Gray pointer in three copies that reload from their vote every cycle, and each copy crosses
// through its own synchronizer and is voted on the far side, so one upset in a pointer or
// synchronizer flop is outvoted. Nothing is reset, and each side zeroes its own pointer on its
// zero input instead.
//
// The two zero inputs may come in either order and more than once. From the first zero of a
// flush neither side may move until both have zeroed and each zeroed pointer has crossed to the
// other side, after which the FIFO is empty. The port flush's phases keep this order.
module um_async_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 8,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH) + 1
) (
    input  logic                   write_clk,
    input  logic                   write_zero,
    input  logic                   write_enable,
    input  logic [      WIDTH-1:0] write_data,
    output logic                   write_full,
    output logic [COUNT_WIDTH-1:0] write_free,
    input  logic                   read_clk,
    input  logic                   read_zero,
    input  logic                   read_enable,
    output logic                   read_empty,
    output logic [      WIDTH-1:0] read_data
);

  localparam int unsigned ADDRESS_WIDTH = COUNT_WIDTH - 1;
  localparam int unsigned COPIES = 3;
  // A full FIFO's write pointer is the read pointer with its two top Gray bits inverted
  localparam logic [COUNT_WIDTH-1:0] FULL_FLIP = COUNT_WIDTH'(3) << (COUNT_WIDTH - 2);

  typedef logic [COUNT_WIDTH-1:0] pointer_t;

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("um_async_fifo: DEPTH must be a power of two, at least 2");
  end

  function automatic pointer_t majority(input pointer_t first, input pointer_t second,
                                        input pointer_t third);
    return (first & second) | (first & third) | (second & third);
  endfunction

  function automatic pointer_t to_gray(input pointer_t binary);
    return binary ^ (binary >> 1);
  endfunction

  function automatic pointer_t to_binary(input pointer_t gray);
    pointer_t binary;
    for (int bit_index = 0; bit_index < COUNT_WIDTH; bit_index++) begin
      binary[bit_index] = ^(gray >> bit_index);
    end
    return binary;
  endfunction

  // The copies are packed arrays, because synthesis takes unpacked ones for memories. It also
  // merges equal flops, so make synth must mark the copies keep, as it does those of um_vote_reg.
  pointer_t [COPIES-1:0] write_copy;
  pointer_t              write_gray;
  pointer_t              write_binary;
  pointer_t              write_next;
  pointer_t [COPIES-1:0] read_seen_copy;
  pointer_t              read_seen_gray;
  pointer_t              read_seen_binary;
  logic                  write_step;
  logic                  write_slot;

  pointer_t [COPIES-1:0] read_copy;
  pointer_t              read_gray;
  pointer_t              read_binary;
  pointer_t              read_next;
  pointer_t [COPIES-1:0] write_seen_copy;
  pointer_t              write_seen_gray;
  logic                  read_step;

  logic     [ WIDTH-1:0] storage          [DEPTH];

  // Write side
  assign write_gray = majority(write_copy[0], write_copy[1], write_copy[2]);
  assign write_binary = to_binary(write_gray);
  assign read_seen_gray = majority(read_seen_copy[0], read_seen_copy[1], read_seen_copy[2]);
  assign read_seen_binary = to_binary(read_seen_gray);
  assign write_step = write_enable && !write_zero;

  always_comb begin
    write_next = write_gray;
    if (write_zero) begin
      write_next = '0;
    end else if (write_step) begin
      write_next = to_gray(write_binary + COUNT_WIDTH'(1));
    end
  end

  assign write_full = write_gray == (read_seen_gray ^ FULL_FLIP);
  assign write_free = COUNT_WIDTH'(DEPTH) + read_seen_binary - write_binary;

  // The slot at the write pointer takes write_data in every cycle with room, so that write_enable
  // and write_zero, which can come late from a port, drive only the pointer. The slot is not
  // readable until the pointer steps past it, and a zero drops the contents anyway.
  assign write_slot = !write_full;

  always_ff @(posedge write_clk) begin
    if (write_slot) begin
      storage[write_binary[ADDRESS_WIDTH-1:0]] <= write_data;
    end
  end

  // Read side
  assign read_gray = majority(read_copy[0], read_copy[1], read_copy[2]);
  assign read_binary = to_binary(read_gray);
  assign write_seen_gray = majority(write_seen_copy[0], write_seen_copy[1], write_seen_copy[2]);
  assign read_step = read_enable && !read_zero;

  always_comb begin
    read_next = read_gray;
    if (read_zero) begin
      read_next = '0;
    end else if (read_step) begin
      read_next = to_gray(read_binary + COUNT_WIDTH'(1));
    end
  end

  assign read_empty = read_gray == write_seen_gray;
  assign read_data  = storage[read_binary[ADDRESS_WIDTH-1:0]];

  // Pointer copies and crossings
  // Every copy takes the vote back in every cycle, so an upset is gone after one edge. Each copy
  // has its own process and goes straight from its flop into its own synchronizer, which is never
  // reset.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    always_ff @(posedge write_clk) begin
      write_copy[copy] <= write_next;
    end

    always_ff @(posedge read_clk) begin
      read_copy[copy] <= read_next;
    end

    um_sync #(
        .WIDTH(COUNT_WIDTH),
        .GRAY_CODED(1'b1)
    ) u_write_sync (
        .clk(read_clk),
        .rst_n(1'b1),
        .async_in(write_copy[copy]),
        .sync_out(write_seen_copy[copy])
    );

    um_sync #(
        .WIDTH(COUNT_WIDTH),
        .GRAY_CODED(1'b1)
    ) u_read_sync (
        .clk(write_clk),
        .rst_n(1'b1),
        .async_in(read_copy[copy]),
        .sync_out(read_seen_copy[copy])
    );
  end

endmodule
