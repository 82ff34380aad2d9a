// Degrade decision per logical lane. Each lane's count adds the bytes
// corrected in flits that passed the CRC and eight per block error, and is
// restarted at the end of every window. A lane whose count exceeds the
// threshold is marked bad, one lane per cycle so that every mark gives its
// own event, and stays marked until clear. The marks and the event are held in
// vote registers and every count carries a parity bit.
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

  logic [           23:0]                  window_count;
  logic                                    window_end;
  logic [  NUM_LANES-1:0][ STEP_WIDTH-1:0] step;
  logic [  NUM_LANES-1:0][COUNT_WIDTH-1:0] count;
  logic [  NUM_LANES-1:0][COUNT_WIDTH-1:0] count_next;
  logic [  NUM_LANES-1:0]                  count_parity;
  logic [  NUM_LANES-1:0]                  count_good;
  logic [  NUM_LANES-1:0]                  over;
  logic [  NUM_LANES-1:0]                  pending;
  logic [  NUM_LANES-1:0]                  pick;
  logic [  NUM_LANES-1:0]                  pending_next;
  logic [  NUM_LANES-1:0]                  degraded_next;
  logic [2*NUM_LANES-1:0]                  marks;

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

  // A count whose parity fails restarts from this cycle's step and marks nothing. A flipped
  // high bit would otherwise mark a good lane until software restarts the link.
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      count_good[lane] = (^count[lane]) == count_parity[lane];
      if (window_end || !count_good[lane]) begin
        count_next[lane] = COUNT_WIDTH'(step[lane]);
      end else if (count[lane] > ~COUNT_WIDTH'(step[lane])) begin
        count_next[lane] = '1;
      end else begin
        count_next[lane] = count[lane] + COUNT_WIDTH'(step[lane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!rst_n || clear) begin
        count[lane]        <= '0;
        count_parity[lane] <= 1'b0;
      end else begin
        count[lane]        <= count_next[lane];
        count_parity[lane] <= ^count_next[lane];
      end
    end
  end

  // Threshold, then one mark per cycle, lowest lane first
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      over[lane] = count_good[lane] && count[lane] > COUNT_WIDTH'(threshold);
    end
    pick = '0;
    for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
      if (pending[lane]) begin
        pick = '0;
        pick[lane] = 1'b1;
      end
    end
  end

  // Marks
  always_comb begin
    pending_next  = clear ? '0 : (pending & ~pick) | (over & ~degraded & ~pick);
    degraded_next = clear ? '0 : degraded | pick;
  end

  um_vote_reg #(
      .WIDTH(2 * NUM_LANES)
  ) u_marks_vote (
      .clk,
      .rst_n,
      .load(1'b1),
      .d({pending_next, degraded_next}),
      .q(marks)
  );

  assign {pending, degraded} = marks;

  // The event retrains a link that is up, so it is voted like the marks
  um_vote_reg #(
      .WIDTH(1)
  ) u_event_vote (
      .clk,
      .rst_n,
      .load(1'b1),
      .d(!clear && |pick),
      .q(degrade_event)
  );

endmodule
