// Block lock of one physical receive lane. While unlocked the lane looks for a valid alignment block
// (marker and CRC-8) at every word and locks on a second one with the same lane number exactly
// 1,025 words later. Once locked it checks only the expected position, and a run of misses, or a
// lost signal detect or receive valid, unlocks it.
module um_lane_lock
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [LANE_WIDTH-1:0] word,
    input logic word_valid,
    input logic signal_detect,
    input logic [3:0] miss_limit,
    output logic locked,
    output logic [1:0] lane_number,
    // Position of this word after the block, 0 for the block itself
    output logic [BLOCK_COUNTER_WIDTH-1:0] position,
    output logic block_good,
    output logic block_miss,
    // The next word is the first after a block, scrambled with this lane number
    output logic keystream_restart,
    output logic [1:0] keystream_lane
);

  localparam logic [BLOCK_COUNTER_WIDTH-1:0] LAST_POSITION = BLOCK_COUNTER_WIDTH'(BLOCK_PERIOD - 1);

  typedef enum logic [1:0] {
    LOCK_SEARCH,
    LOCK_CANDIDATE,
    LOCK_LOCKED
  } lock_state_e;

  lock_state_e state;
  logic [3:0] misses;
  logic [7:0] crc;
  logic block_valid;
  logic same_number;
  logic expected;
  logic [BLOCK_COUNTER_WIDTH-1:0] next_position;
  logic [3:0] limit;
  logic lane_present;

  um_block_crc8 u_crc8 (
      .data(word[55:0]),
      .crc
  );

  assign block_valid = word[23:0] == BLOCK_MARKER && word[63:56] == crc;
  assign same_number = word[25:24] == lane_number;
  assign expected = state != LOCK_SEARCH && position == '0;
  assign next_position = (position == LAST_POSITION) ? '0 : position + 1'b1;
  assign limit = (miss_limit == '0) ? 4'd1 : miss_limit;
  assign lane_present = word_valid && signal_detect;

  assign locked = state == LOCK_LOCKED;
  assign keystream_restart = expected || (block_valid && !locked);
  assign keystream_lane = (block_valid && !locked) ? word[25:24] : lane_number;
  assign block_good = lane_present && expected && block_valid && same_number;
  assign block_miss = lane_present && locked && position == '0 && !(block_valid && same_number);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= LOCK_SEARCH;
      misses      <= '0;
      position    <= '0;
      lane_number <= '0;
    end else if (!lane_present) begin
      state  <= LOCK_SEARCH;
      misses <= '0;
    end else begin
      position <= next_position;
      case (state)
        LOCK_SEARCH: begin
          if (block_valid) begin
            state       <= LOCK_CANDIDATE;
            lane_number <= word[25:24];
            position    <= 11'd1;
          end
        end

        // A valid block anywhere else restarts the candidate, so a false first match costs
        // no more than the true block's own period
        LOCK_CANDIDATE: begin
          if (block_valid) begin
            lane_number <= word[25:24];
            position    <= 11'd1;
            if (expected && same_number) begin
              state  <= LOCK_LOCKED;
              misses <= '0;
            end
          end else if (expected) begin
            state <= LOCK_SEARCH;
          end
        end

        LOCK_LOCKED: begin
          if (position == '0) begin
            if (block_valid && same_number) begin
              misses <= '0;
            end else if (misses + 4'd1 >= limit) begin
              state  <= LOCK_SEARCH;
              misses <= '0;
            end else begin
              misses <= misses + 4'd1;
            end
          end
        end

        // The spare code is reached only by an upset, and would otherwise hold the lane unlocked
        default: begin
          state  <= LOCK_SEARCH;
          misses <= '0;
        end
      endcase
    end
  end

endmodule
