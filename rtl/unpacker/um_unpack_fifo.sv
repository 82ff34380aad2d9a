// Flop FIFO that takes up to two entries and gives one per cycle
module um_unpack_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned IndexWidth = $clog2(DEPTH),
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // push_valid[1] is only set together with push_valid[0]
    input  logic [           1:0]            push_valid,
    input  logic [           1:0][WIDTH-1:0] push_data,
    input  logic                             pop,
    output logic [     WIDTH-1:0]            head,
    output logic                             not_empty,
    output logic [CountWidth-1:0]            count
);

  logic [     WIDTH-1:0] storage      [DEPTH];
  logic [IndexWidth-1:0] write_index;
  logic [IndexWidth-1:0] read_index;
  logic [IndexWidth-1:0] second_index;
  logic [CountWidth-1:0] push_count;

  if (DEPTH != (1 << IndexWidth) || DEPTH < 2) begin : g_depth_check
    $error("um_unpack_fifo: DEPTH must be a power of two, at least 2");
  end

  assign second_index = write_index + IndexWidth'(1);
  assign push_count = CountWidth'(push_valid[0]) + CountWidth'(push_valid[1]);
  assign head = storage[read_index];
  assign not_empty = count != '0;

  // Pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index <= '0;
      count <= '0;
    end else begin
      write_index <= write_index + IndexWidth'(push_count);
      if (pop) begin
        read_index <= read_index + IndexWidth'(1);
      end
      count <= count + push_count - CountWidth'(pop);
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
