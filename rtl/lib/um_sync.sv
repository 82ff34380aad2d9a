// Two-flop synchronizer for independent asynchronous bits
module um_sync #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    // The input is a Gray-coded count that steps up. Only the simulation's random delay reads it.
    /* verilator lint_off UNUSEDPARAM */
    parameter bit GRAY_CODED = 1'b0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] async_in,
    output logic [WIDTH-1:0] sync_out
);

  // Each bit is synchronized on its own, so a multi-bit bus that changes in
  // several bits at once may be seen in a mix of old and new bits for a cycle.
  logic [WIDTH-1:0] first_stage;
  logic [WIDTH-1:0] first_stage_next;

`ifdef UM_SYNC_RANDOM_DELAY

  // Random extra cycle
  // A changed bit may stay out of the first stage for one more cycle, as if the flop had resolved
  // to the old value, so that no test relies on the exact latency. A Gray-coded count is held back
  // only when it moved exactly one step since the last edge. Holding one bit of a count that moved
  // several steps would make up a value that was never held, which the crossing's maximum delay
  // rules out in silicon.
  logic [WIDTH-1:0] draw;
  logic [WIDTH-1:0] changed;
  logic [WIDTH-1:0] late;

`ifdef UM_FORMAL
  // Left undriven on purpose: the proof flow makes an undriven net a free value in every step
  (* anyseq *) logic [WIDTH-1:0] free_draw;
  assign draw = free_draw;
`else
  always_ff @(posedge clk) begin
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      draw[bit_index] <= 1'($urandom);
    end
  end
`endif

  assign changed = async_in ^ first_stage;
  assign first_stage_next = async_in ^ late;

  if (GRAY_CODED) begin : g_gray_coded
    // At most one bit is held, so one flag covers the value
    logic [WIDTH-1:0] input_binary;
    logic [WIDTH-1:0] stage_binary;
    logic             one_step;
    logic             value_held;

    always_comb begin
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        input_binary[bit_index] = ^(async_in >> bit_index);
        stage_binary[bit_index] = ^(first_stage >> bit_index);
      end
    end

    assign one_step = input_binary == stage_binary + WIDTH'(1);
    assign late = (one_step && !value_held) ? changed & draw : '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        value_held <= 1'b0;
      end else begin
        value_held <= late != '0;
      end
    end
  end else begin : g_independent
    logic [WIDTH-1:0] held;

    assign late = changed & draw & ~held;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held <= '0;
      end else begin
        held <= late;
      end
    end
  end

`else
  assign first_stage_next = async_in;
`endif

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_stage <= RESET_VALUE;
      sync_out    <= RESET_VALUE;
    end else begin
      first_stage <= first_stage_next;
      sync_out    <= first_stage;
    end
  end

endmodule
