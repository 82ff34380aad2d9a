// Lane deskew. Every locked lane knows the position of its current word in the block period, so the
// difference of two lanes' positions is their skew. We delay each active lane by how far it runs
// ahead of the latest active lane, through a 16-word history per lane, and flag every lane that
// trails some usable lane by more than the specification's 16 cycles as late. The skew arithmetic
// is registered twice, so delays follow a lock change two cycles later.
module um_deskew
  import um_pkg::*;
#(
    localparam int unsigned SKEW_WIDTH = $clog2(MAX_SKEW_CYCLES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_LANES-1:0][LANE_WIDTH-1:0] word,
    input logic [NUM_LANES-1:0][BLOCK_COUNTER_WIDTH-1:0] position,
    input logic [NUM_LANES-1:0] locked,
    // A valid block at its expected position, also the one on which the lane locks
    input logic [NUM_LANES-1:0] block_good,
    input logic [NUM_LANES-1:0] usable,
    input logic [NUM_LANES-1:0] active,
    output logic [NUM_LANES-1:0] late,
    output logic [NUM_LANES-1:0][SKEW_WIDTH-1:0] delay,
    output logic [NUM_LANES-1:0][LANE_WIDTH-1:0] aligned_word,
    output logic [NUM_LANES-1:0] aligned_block
);

  localparam int unsigned HISTORY_DEPTH = MAX_SKEW_CYCLES;
  localparam int unsigned POINTER_WIDTH = $clog2(HISTORY_DEPTH);
  localparam int unsigned DISTANCE_WIDTH = BLOCK_COUNTER_WIDTH + 1;
  localparam logic [DISTANCE_WIDTH-1:0] PERIOD = DISTANCE_WIDTH'(BLOCK_PERIOD);
  localparam logic [DISTANCE_WIDTH-1:0] HALF_PERIOD = DISTANCE_WIDTH'(BLOCK_PERIOD / 2);

  // Skew of every ordered pair, p ahead of q
  logic [NUM_LANES-1:0][NUM_LANES-1:0][DISTANCE_WIDTH-1:0] distance;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] near_ahead;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] far_ahead;
  logic [NUM_LANES-1:0][NUM_LANES-1:0][SKEW_WIDTH-1:0] lead;
  logic [NUM_LANES-1:0][SKEW_WIDTH-1:0] next_delay;
  logic [NUM_LANES-1:0] next_late;

  // History of each lane, the word at the head carries its block flag
  logic [LANE_WIDTH-1:0] history_word[NUM_LANES][HISTORY_DEPTH];
  logic [NUM_LANES-1:0][HISTORY_DEPTH-1:0] history_block;
  logic [POINTER_WIDTH-1:0] write_pointer;
  logic [NUM_LANES-1:0] at_block;
  logic [NUM_LANES-1:0][POINTER_WIDTH-1:0] read_pointer;
  logic [NUM_LANES-1:0][LANE_WIDTH-1:0] delayed_word;
  logic [NUM_LANES-1:0] delayed_block;

  always_comb begin
    for (int p = 0; p < NUM_LANES; p++) begin
      for (int q = 0; q < NUM_LANES; q++) begin
        distance[p][q] = DISTANCE_WIDTH'(position[p]) - DISTANCE_WIDTH'(position[q]);
        if (distance[p][q][DISTANCE_WIDTH-1]) begin
          distance[p][q] = distance[p][q] + PERIOD;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      near_ahead <= '0;
      far_ahead  <= '0;
      lead       <= '0;
    end else begin
      for (int p = 0; p < NUM_LANES; p++) begin
        for (int q = 0; q < NUM_LANES; q++) begin
          near_ahead[p][q] <= locked[p] && locked[q] &&
              distance[p][q] <= DISTANCE_WIDTH'(MAX_SKEW_CYCLES);
          far_ahead[p][q] <= locked[p] && locked[q] &&
              distance[p][q] > DISTANCE_WIDTH'(MAX_SKEW_CYCLES) && distance[p][q] <= HALF_PERIOD;
          lead[p][q] <= distance[p][q][SKEW_WIDTH-1:0];
        end
      end
    end
  end

  // Delay is the lead over the latest active lane. A lane outside the active set gets none, so its
  // lock changes never reach the aligner's setup and restart the stable count.
  always_comb begin
    for (int p = 0; p < NUM_LANES; p++) begin
      next_delay[p] = '0;
      next_late[p]  = 1'b0;
      for (int q = 0; q < NUM_LANES; q++) begin
        if (active[p] && active[q] && near_ahead[p][q] && lead[p][q] > next_delay[p]) begin
          next_delay[p] = lead[p][q];
        end
        if (usable[q] && far_ahead[q][p]) begin
          next_late[p] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay <= '0;
      late  <= '0;
    end else begin
      delay <= next_delay;
      late  <= next_late;
    end
  end

  // Lane histories. The block on which a lane locks is flagged too, because a lane with a long
  // delay can start delivering before its history has passed that block.
  always_comb begin
    for (int p = 0; p < NUM_LANES; p++) begin
      at_block[p] = block_good[p] || (locked[p] && position[p] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      history_block <= '0;
    end else begin
      write_pointer <= write_pointer + 1'b1;
      for (int p = 0; p < NUM_LANES; p++) begin
        history_block[p][write_pointer] <= at_block[p];
      end
    end
  end

  // Words are read only behind their block flag, which is reset
  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_LANES; p++) begin
      history_word[p][write_pointer] <= word[p];
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_LANES; p++) begin
      read_pointer[p] = write_pointer - POINTER_WIDTH'(delay[p]);
      if (delay[p] == '0) begin
        delayed_word[p]  = word[p];
        delayed_block[p] = at_block[p];
      end else begin
        delayed_word[p]  = history_word[p][read_pointer[p]];
        delayed_block[p] = history_block[p][read_pointer[p]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aligned_block <= '0;
    end else begin
      aligned_block <= delayed_block;
    end
  end

  always_ff @(posedge clk) begin
    aligned_word <= delayed_word;
  end

endmodule
