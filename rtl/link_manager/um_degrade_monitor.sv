// Degrade decision per logical lane. Each lane's count adds the bytes
// corrected in flits that passed the CRC and eight per block error, and is
// restarted at the end of every window. A lane whose count exceeds the
// threshold is marked bad, one lane per cycle so that every mark gives its
// own event, and stays marked until clear.
module um_degrade_monitor
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        clear,
    input logic [23:0] window,
    input logic [15:0] threshold,

    input logic                      corrected_valid,
    input logic [NUM_LANES-1:0][1:0] lane_corrected,
    input logic [NUM_LANES-1:0]      block_error,

    output logic [NUM_LANES-1:0] degraded,
    output logic                 degrade_event
);

  localparam int unsigned COUNT_WIDTH = 17;
  localparam int unsigned STEP_WIDTH = 4;
  localparam logic [STEP_WIDTH-1:0] BLOCK_ERROR_WEIGHT = STEP_WIDTH'(8);

  logic [         23:0]                  window_count;
  logic                                  window_end;
  logic [NUM_LANES-1:0][ STEP_WIDTH-1:0] step;
  logic [NUM_LANES-1:0][COUNT_WIDTH-1:0] count;
  logic [NUM_LANES-1:0]                  over;
  logic [NUM_LANES-1:0]                  pending;
  logic [NUM_LANES-1:0]                  pick;

  // Window
  always_comb begin
    window_end = (window <= 24'd1) || (window_count >= window - 24'd1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || window_end) begin
      window_count <= '0;
    end else begin
      window_count <= window_count + 24'd1;
    end
  end

  // Per-lane counts, saturating
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      step[lane] = (corrected_valid ? STEP_WIDTH'(lane_corrected[lane]) : '0)
          + (block_error[lane] ? BLOCK_ERROR_WEIGHT : '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!rst_n || clear) begin
        count[lane] <= '0;
      end else if (window_end) begin
        count[lane] <= COUNT_WIDTH'(step[lane]);
      end else if (count[lane] > ~COUNT_WIDTH'(step[lane])) begin
        count[lane] <= '1;
      end else begin
        count[lane] <= count[lane] + COUNT_WIDTH'(step[lane]);
      end
    end
  end

  // Threshold, then one mark per cycle, lowest lane first
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      over[lane] = count[lane] > COUNT_WIDTH'(threshold);
    end
    pick = '0;
    for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
      if (pending[lane]) begin
        pick = '0;
        pick[lane] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pending       <= '0;
      degraded      <= '0;
      degrade_event <= 1'b0;
    end else begin
      pending       <= (pending & ~pick) | (over & ~degraded & ~pick);
      degraded      <= degraded | pick;
      degrade_event <= |pick;
    end
  end

endmodule
