// Far parameter block capture. Good blocks of one period arrive within the skew window, so the
// first one opens a window of 17 cycles, and at its end we publish the block of the lowest good
// logical lane that had one.
module um_param_capture
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_LANES-1:0][LANE_WIDTH-1:0] word,
    input logic [NUM_LANES-1:0] block_good,
    input logic [NUM_LANES-1:0] lane_good,
    input logic reversed,
    output logic param_valid,
    output param_block_t param
);

  localparam int unsigned WINDOW_WIDTH = $clog2(MAX_SKEW_CYCLES + 2);
  localparam logic [WINDOW_WIDTH-1:0] WINDOW_END = WINDOW_WIDTH'(MAX_SKEW_CYCLES + 1);

  logic window_open;
  logic [WINDOW_WIDTH-1:0] window_count;
  logic [NUM_LANES-1:0] pending;
  param_block_t captured[NUM_LANES];
  logic chosen_valid;
  logic [1:0] chosen_physical;

  // Lowest good logical lane with a block in this window
  always_comb begin
    chosen_valid = 1'b0;
    chosen_physical = '0;
    for (int n = NUM_LANES - 1; n >= 0; n--) begin
      if (lane_good[n] && pending[2'(n)^{2{reversed}}]) begin
        chosen_valid = 1'b1;
        chosen_physical = 2'(n) ^ {2{reversed}};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_open  <= 1'b0;
      window_count <= '0;
      pending      <= '0;
      param_valid  <= 1'b0;
    end else begin
      param_valid <= 1'b0;
      if (window_open && window_count == WINDOW_END) begin
        window_open <= 1'b0;
        pending     <= '0;
        param_valid <= chosen_valid;
      end else begin
        pending <= pending | block_good;
        if (window_open) begin
          window_count <= window_count + 1'b1;
        end else if (block_good != '0) begin
          window_open  <= 1'b1;
          window_count <= '0;
        end
      end
    end
  end

  // Parameter fields are read only behind param_valid
  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_LANES; p++) begin
      if (block_good[p]) begin
        captured[p] <= word[p][55:26];
      end
    end
    if (window_open && window_count == WINDOW_END) begin
      param <= captured[chosen_physical];
    end
  end

endmodule
