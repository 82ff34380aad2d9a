// Receive lane aligner. Each physical lane is registered, locked on its alignment blocks, which
// also give its lane number and word position, and descrambled with the keystream of that lane
// number from its own blocks. From the lane numbers we pick straight or reversed order, the deskew
// delays every active lane to the latest one, and the gearbox rebuilds 256-bit beats framed by the
// block position. A lane's word reaches beat_out three cycles
// after it arrives, plus its deskew delay.
module um_rx_aligner
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_LANES-1:0][LANE_WIDTH-1:0] phy_rx_data,
    input logic [NUM_LANES-1:0] phy_rx_valid,
    input logic [NUM_LANES-1:0] signal_detect,
    um_rx_beat_if.source beat_out,
    um_lane_status_if.aligner lane_status,
    um_link_status_if.consumer link,
    // Only the lock miss limit is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input um_config_t config_regs,
    /* verilator lint_on UNUSEDSIGNAL */
    output um_events_t events
);

  localparam int unsigned SKEW_WIDTH = $clog2(MAX_SKEW_CYCLES + 1);
  localparam logic [1:0] STABLE_CYCLES = 2'd3;
  localparam logic [BLOCK_COUNTER_WIDTH-1:0] PERIOD = BLOCK_COUNTER_WIDTH'(BLOCK_PERIOD);

  function automatic int unsigned count_ones(input logic [NUM_LANES-1:0] bits);
    int unsigned total;
    total = 0;
    for (int i = 0; i < NUM_LANES; i++) begin
      total += int'(bits[i]);
    end
    return total;
  endfunction

  function automatic int unsigned lane_count(input link_width_e width);
    case (width)
      WIDTH_X4: return 4;
      WIDTH_X2: return 2;
      WIDTH_X1: return 1;
      default:  return 0;
    endcase
  endfunction

  // Input registers
  logic [NUM_LANES-1:0][LANE_WIDTH-1:0] word;
  logic [NUM_LANES-1:0] word_valid;
  logic [NUM_LANES-1:0] detect;

  // Lane lock
  logic [NUM_LANES-1:0] locked;
  logic [NUM_LANES-1:0][1:0] lane_number;
  logic [NUM_LANES-1:0][BLOCK_COUNTER_WIDTH-1:0] position;
  logic [NUM_LANES-1:0] block_good;
  logic [NUM_LANES-1:0] block_miss;
  logic [NUM_LANES-1:0] keystream_restart;
  logic [NUM_LANES-1:0][1:0] keystream_lane;
  logic [NUM_LANES-1:0][LANE_WIDTH-1:0] keystream;
  logic [NUM_LANES-1:0][LANE_WIDTH-1:0] descrambled;

  // Order and lane quality
  logic [NUM_LANES-1:0] straight;
  logic [NUM_LANES-1:0] crossed;
  logic reversed;
  logic [NUM_LANES-1:0] usable;
  logic [NUM_LANES-1:0] late;
  logic [NUM_LANES-1:0] physical_good;
  logic [NUM_LANES-1:0] logical_good;
  logic [NUM_LANES-1:0][1:0] slot_physical;
  logic [NUM_LANES-1:0] active;
  logic all_active_good;

  // Deskew
  logic [NUM_LANES-1:0][SKEW_WIDTH-1:0] delay;
  logic [NUM_LANES-1:0][LANE_WIDTH-1:0] aligned_word;
  // Aligned block flags and the slot state are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_LANES-1:0] aligned_block;
  logic slot_active;
  /* verilator lint_on UNUSEDSIGNAL */
  logic slot_continues;
  logic [BLOCK_COUNTER_WIDTH-1:0] reference_position;
  logic [BLOCK_COUNTER_WIDTH-1:0] aligned_position;
  logic [$bits(lane_map_t)+1+NUM_LANES*SKEW_WIDTH-1:0] setup;
  logic [$bits(lane_map_t)+1+NUM_LANES*SKEW_WIDTH-1:0] last_setup;
  logic [1:0] stable_count;
  logic deliver;

  // Block errors by logical lane
  logic [NUM_LANES-1:0] block_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid <= '0;
      detect     <= '0;
    end else begin
      word_valid <= phy_rx_valid;
      detect     <= signal_detect;
    end
  end

  // Lane words are used only behind their lane's lock
  always_ff @(posedge clk) begin
    word <= phy_rx_data;
  end

  for (genvar p = 0; p < NUM_LANES; p++) begin : g_lane
    um_lane_lock u_lane_lock (
        .clk,
        .rst_n,
        .word             (word[p]),
        .word_valid       (word_valid[p]),
        .signal_detect    (detect[p]),
        .miss_limit       (config_regs.lock_miss_limit),
        .locked           (locked[p]),
        .lane_number      (lane_number[p]),
        .position         (position[p]),
        .block_good       (block_good[p]),
        .block_miss       (block_miss[p]),
        .keystream_restart(keystream_restart[p]),
        .keystream_lane   (keystream_lane[p])
    );

    um_scrambler u_descrambler (
        .clk,
        .rst_n,
        .restart    (keystream_restart[p]),
        .lane_number(keystream_lane[p]),
        .keystream  (keystream[p])
    );

    assign descrambled[p] = word[p] ^ keystream[p];
  end

  // Lane order: physical p carries logical p when straight and 3 - p when reversed
  always_comb begin
    for (int p = 0; p < NUM_LANES; p++) begin
      straight[p] = locked[p] && lane_number[p] == 2'(p);
      crossed[p]  = locked[p] && lane_number[p] == ~2'(p);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reversed <= 1'b0;
    end else begin
      reversed <= count_ones(crossed) > count_ones(straight);
    end
  end

  assign usable = reversed ? crossed : straight;

  um_deskew u_deskew (
      .clk,
      .rst_n,
      .word(descrambled),
      .position,
      .locked,
      .block_good,
      .usable,
      .active,
      .late,
      .delay,
      .aligned_word,
      .aligned_block
  );

  always_comb begin
    physical_good = usable & ~late & word_valid & detect;
    for (int n = 0; n < NUM_LANES; n++) begin
      logical_good[n] = physical_good[2'(n)^{2{reversed}}];
    end
  end

  // Active slots of the receive lane set
  always_comb begin
    active = '0;
    all_active_good = link.rx_lanes.width != WIDTH_NONE;
    for (int s = 0; s < NUM_LANES; s++) begin
      slot_physical[s] = link.rx_lanes.lane[s] ^ {2{reversed}};
      if (s < lane_count(link.rx_lanes.width)) begin
        active[slot_physical[s]] = 1'b1;
        all_active_good = all_active_good && logical_good[link.rx_lanes.lane[s]];
      end
    end
  end

  // Position of the aligned words, taken from the lane of slot 0. Inside a flit the position just
  // counts on, so a lane change cannot tear a flit that is being delivered.
  always_comb begin
    reference_position = position[slot_physical[0]] - BLOCK_COUNTER_WIDTH'(delay[slot_physical[0]]);
    if (position[slot_physical[0]] < BLOCK_COUNTER_WIDTH'(delay[slot_physical[0]])) begin
      reference_position = reference_position + PERIOD;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aligned_position <= '0;
    end else if (slot_continues) begin
      aligned_position <= (aligned_position == PERIOD - 1'b1) ? '0 : aligned_position + 1'b1;
    end else begin
      aligned_position <= reference_position;
    end
  end

  // Flits are framed only once the lane set and its delays have settled. An upset of last_setup
  // holds delivery off for three cycles and costs one slot at most, so it keeps one copy.
  assign setup = {link.rx_lanes, reversed, delay};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_setup   <= '0;
      stable_count <= '0;
    end else begin
      last_setup <= setup;
      if (setup != last_setup || !all_active_good) begin
        stable_count <= '0;
      end else if (stable_count != STABLE_CYCLES) begin
        stable_count <= stable_count + 1'b1;
      end
    end
  end

  assign deliver = link.rx_enable && all_active_good && stable_count == STABLE_CYCLES;

  um_rx_gearbox u_rx_gearbox (
      .clk,
      .rst_n,
      .aligned_word,
      .position(aligned_position),
      .rx_width(link.rx_lanes.width),
      .physical_lane(slot_physical),
      .deliver,
      .beat_valid(beat_out.valid),
      .beat_data(beat_out.data),
      .beat_first(beat_out.first),
      .beat_last(beat_out.last),
      .slot_active,
      .slot_continues
  );

  um_param_capture u_param_capture (
      .clk,
      .rst_n,
      .word,
      .block_good,
      .lane_good(logical_good),
      .reversed,
      .param_valid(lane_status.param_valid),
      .param(lane_status.param)
  );

  // Status
  always_comb begin
    block_error = '0;
    for (int p = 0; p < NUM_LANES; p++) begin
      if (block_miss[p]) begin
        block_error[lane_number[p]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_status.lane_good   <= '0;
      lane_status.block_error <= '0;
    end else begin
      lane_status.lane_good   <= logical_good;
      lane_status.block_error <= block_error;
    end
  end

  assign lane_status.lane_locked = locked;
  assign lane_status.lane_number = lane_number;
  assign lane_status.reversed = reversed;

  always_comb begin
    events = '0;
    events.lane_block_error = lane_status.block_error;
  end

endmodule
