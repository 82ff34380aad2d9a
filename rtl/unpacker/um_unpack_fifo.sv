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

  typedef struct packed {
    logic [INDEX_WIDTH-1:0] write_index;
    logic [INDEX_WIDTH-1:0] read_index;
    logic [COUNT_WIDTH-1:0] count;
  } pointers_t;

  pointers_t                   pointers;
  pointers_t                   pointers_next;
  logic      [      WIDTH-1:0] storage       [DEPTH];
  logic      [INDEX_WIDTH-1:0] write_index;
  logic      [INDEX_WIDTH-1:0] read_index;
  logic      [INDEX_WIDTH-1:0] second_index;
  logic      [INDEX_WIDTH-1:0] third_index;
  logic      [COUNT_WIDTH-1:0] push_count;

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
  // The indices and the count sit in one vote register. An upset of any of them would shift the
  // FIFO against its data until rst_n.
  always_comb begin
    pointers_next.write_index = pointers.write_index;
    if (push_valid[1]) begin
      pointers_next.write_index = third_index;
    end else if (push_valid[0]) begin
      pointers_next.write_index = second_index;
    end
    pointers_next.read_index = pop ? next_index(pointers.read_index) : pointers.read_index;
    pointers_next.count = pointers.count + push_count - COUNT_WIDTH'(pop);
  end

  um_vote_reg #(
      .WIDTH($bits(pointers_t))
  ) u_pointers (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (pointers_next),
      .q   (pointers)
  );

  assign write_index = pointers.write_index;
  assign read_index  = pointers.read_index;
  assign count       = pointers.count;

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
