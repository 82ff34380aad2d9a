// Flop FIFO that takes up to two entries and gives one per cycle
module um_unpack_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned INDEX_WIDTH = $clog2(DEPTH),
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // push_valid[1] is only set together with push_valid[0]
    input  logic [            1:0]            push_valid,
    input  logic [            1:0][WIDTH-1:0] push_data,
    input  logic                              pop,
    output logic [      WIDTH-1:0]            head,
    output logic                              not_empty,
    output logic [COUNT_WIDTH-1:0]            count
);

  localparam logic [INDEX_WIDTH-1:0] LAST_INDEX = INDEX_WIDTH'(DEPTH - 1);

  logic [      WIDTH-1:0] storage      [DEPTH];
  logic [INDEX_WIDTH-1:0] write_index;
  logic [INDEX_WIDTH-1:0] read_index;
  logic [INDEX_WIDTH-1:0] second_index;
  logic [INDEX_WIDTH-1:0] third_index;
  logic [COUNT_WIDTH-1:0] push_count;

  if (DEPTH < 2) begin : g_depth_check
    $error("um_unpack_fifo: DEPTH must be at least 2");
  end

  function automatic logic [INDEX_WIDTH-1:0] next_index(logic [INDEX_WIDTH-1:0] index);
    return (index == LAST_INDEX) ? '0 : index + INDEX_WIDTH'(1);
  endfunction

  assign second_index = next_index(write_index);
  assign third_index = next_index(second_index);
  assign push_count = COUNT_WIDTH'(push_valid[0]) + COUNT_WIDTH'(push_valid[1]);
  assign head = storage[read_index];
  assign not_empty = count != '0;

  // Pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index <= '0;
      count <= '0;
    end else begin
      if (push_valid[1]) begin
        write_index <= third_index;
      end else if (push_valid[0]) begin
        write_index <= second_index;
      end
      if (pop) begin
        read_index <= next_index(read_index);
      end
      count <= count + push_count - COUNT_WIDTH'(pop);
    end
  end

  // Storage, qualified by count
  always_ff @(posedge clk) begin
    if (push_valid[0]) begin
      storage[write_index] <= push_data[0];
    end
    if (push_valid[1]) begin
      storage[second_index] <= push_data[1];
    end
  end

endmodule
