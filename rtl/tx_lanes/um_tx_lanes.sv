// FEC encoder and lane distributor. A free-running position counter marks the alignment block every
// 1,025th cycle and the flit slots between blocks, each slot aligned to its own length from the word
// after the block. The link mode and lane set are registered here and read at a slot start, and a
// flit slot takes the sequencer's eight beats at the pace of the width. Beats are held one cycle while
// the check symbols of beat 7 are computed, then striped, scrambled and registered onto the lanes.
// Only a first beat starts a slot, and a slot that misses a beat is sent as filler from there on, so
// framing recovers from a lost or stray beat within one slot.
module um_tx_lanes
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,
    um_tx_beat_if.sink beat_in,
    um_link_status_if.consumer link,
    output logic [NUM_LANES-1:0][LANE_WIDTH-1:0] phy_tx_data,
    output logic [NUM_LANES-1:0] phy_tx_idle
);

  localparam logic [BLOCK_COUNTER_WIDTH-1:0] LAST_POSITION = BLOCK_COUNTER_WIDTH'(BLOCK_PERIOD - 1);
  localparam int unsigned SLOT_INDEX_WIDTH = 5;
  localparam logic [SLOT_INDEX_WIDTH-1:0] FILLER_SLOT_MASK = 5'd7;
  localparam logic [BEAT_INDEX_WIDTH-1:0] LAST_BEAT = BEAT_INDEX_WIDTH'(BEATS_PER_FLIT - 1);
  localparam int unsigned FIRST_CHECK_BYTE = FEC_BYTE - (BEATS_PER_FLIT - 1) * BEAT_BYTES;

  // Words per flit minus one, and words per beat minus one
  function automatic logic [SLOT_INDEX_WIDTH-1:0] slot_mask_of(input link_width_e width);
    case (width)
      WIDTH_X4: return 5'd7;
      WIDTH_X2: return 5'd15;
      default:  return 5'd31;
    endcase
  endfunction

  function automatic logic [1:0] beat_mask_of(input link_width_e width);
    case (width)
      WIDTH_X4: return 2'd0;
      WIDTH_X2: return 2'd1;
      default:  return 2'd3;
    endcase
  endfunction

  function automatic int unsigned lane_count(input link_width_e width);
    case (width)
      WIDTH_X4: return 4;
      WIDTH_X2: return 2;
      WIDTH_X1: return 1;
      default:  return 0;
    endcase
  endfunction

  // Word in the output stage: 0 is the block, 1 to 1,024 the data words
  logic [BLOCK_COUNTER_WIDTH-1:0] position;
  logic slot_flit;
  logic slot_abort;
  logic slot_sending;
  link_width_e slot_width;
  logic [SLOT_INDEX_WIDTH-1:0] slot_mask;
  logic [NUM_LANES-1:0] lane_active;
  logic [NUM_LANES-1:0][1:0] lane_source;
  logic [BEAT_WIDTH-1:0] beat_data;

  logic next_is_data;
  logic [SLOT_INDEX_WIDTH-1:0] next_index;
  logic slot_boundary;
  link_width_e new_width;
  logic [SLOT_INDEX_WIDTH-1:0] new_mask;
  logic flit_mode;
  logic slot_start;
  logic beat_start;
  logic beat_missing;
  logic stray_beat;
  logic take;
  logic [NUM_LANES-1:0] new_active;
  logic [NUM_LANES-1:0][1:0] new_source;
  logic sampled_flit_mode;
  link_width_e sampled_width;
  logic [NUM_LANES-1:0] sampled_active;
  logic [NUM_LANES-1:0][1:0] sampled_source;

  logic block_word;
  logic [SLOT_INDEX_WIDTH-1:0] word_index;
  logic [BEAT_INDEX_WIDTH-1:0] beat_index;
  logic [1:0] word_in_beat;
  logic beat_done;
  logic [FEC_BYTES-1:0][7:0] check_bytes;
  logic [BEAT_WIDTH-1:0] beat_filled;
  logic [NUM_LANES-1:0] lane_on;

  // Slot decision for the next word
  assign next_is_data = position != LAST_POSITION;
  assign next_index = position[SLOT_INDEX_WIDTH-1:0];
  assign slot_boundary = next_is_data && ((next_index & slot_mask) == '0);

  assign new_width = link.tx_lanes.width;
  assign new_mask = slot_mask_of(sampled_width);
  assign flit_mode = (link.tx_mode == TX_MODE_CONTROL || link.tx_mode == TX_MODE_FLITS) &&
      new_width != WIDTH_NONE;
  assign slot_start = slot_boundary && sampled_flit_mode && ((next_index & new_mask) == '0);
  assign beat_start = next_is_data && !slot_boundary && slot_flit &&
      ((next_index[1:0] & beat_mask_of(
      slot_width
  )) == '0);

  // A first beat is never taken inside a slot, because it belongs to the next one. A beat that
  // is not first and arrives outside a flit slot is left over from a broken flit and is dropped.
  assign beat_missing = beat_start && !slot_abort && !(beat_in.valid && !beat_in.first);
  assign slot_sending = slot_flit && !slot_abort;
  assign stray_beat = !slot_boundary && !slot_sending && beat_in.valid && !beat_in.first;
  // The sequencer registers the mode as we do, but it can still have no flit ready, so a slot
  // start is ready only for a beat on offer.
  assign beat_in.ready = (slot_start && beat_in.valid) ||
      (beat_start && !slot_abort && !beat_in.first) || stray_beat;
  assign take = beat_in.ready && beat_in.valid;

  // Physical lane of each slot, lowest slot first on a repeated lane
  always_comb begin
    new_active = '0;
    new_source = '0;
    for (int s = NUM_LANES - 1; s >= 0; s--) begin
      if (s < lane_count(new_width)) begin
        new_active[link.tx_lanes.lane[s]] = 1'b1;
        new_source[link.tx_lanes.lane[s]] = 2'(s);
      end
    end
  end

  // Link commands, one cycle late. We register them so that no path runs from the link manager
  // through this unit into the sequencer's handshake. They are loaded in reset as well, from the
  // link manager's reset values, so a beat offered in the first cycle after reset is still taken.
  // They keep one copy, because they are read only at a slot start, where a wrong value costs one
  // flit that the far end rejects.
  always_ff @(posedge clk) begin
    sampled_flit_mode <= flit_mode;
    sampled_width     <= new_width;
    sampled_active    <= new_active;
    sampled_source    <= new_source;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position    <= '0;
      slot_flit   <= 1'b0;
      slot_abort  <= 1'b0;
      slot_width  <= WIDTH_NONE;
      slot_mask   <= FILLER_SLOT_MASK;
      lane_active <= '0;
      lane_source <= '0;
    end else begin
      position <= next_is_data ? position + 1'b1 : '0;
      if (slot_boundary) begin
        slot_abort <= 1'b0;
      end else if (beat_missing) begin
        slot_abort <= 1'b1;
      end
      if (slot_boundary) begin
        if (slot_start && beat_in.valid && beat_in.first) begin
          slot_flit   <= 1'b1;
          slot_width  <= sampled_width;
          slot_mask   <= new_mask;
          lane_active <= sampled_active;
          lane_source <= sampled_source;
        end else begin
          slot_flit <= 1'b0;
          slot_mask <= FILLER_SLOT_MASK;
        end
      end
    end
  end

  // Beat in hand, read only in flit slots
  always_ff @(posedge clk) begin
    if (take) begin
      beat_data <= beat_in.data;
    end
  end

  // Place of the word in its flit
  assign block_word = position == '0;
  assign word_index = position[SLOT_INDEX_WIDTH-1:0] - 1'b1;
  always_comb begin
    case (slot_width)
      WIDTH_X4: begin
        beat_index   = word_index[2:0];
        word_in_beat = 2'd0;
      end
      WIDTH_X2: begin
        beat_index   = word_index[3:1];
        word_in_beat = {1'b0, word_index[0]};
      end
      default: begin
        beat_index   = word_index[4:2];
        word_in_beat = word_index[1:0];
      end
    endcase
  end
  assign beat_done = slot_flit && !block_word && (word_in_beat == beat_mask_of(slot_width));

  um_fec_encoder u_fec_encoder (
      .clk,
      .rst_n,
      .beat_data,
      .beat_index,
      .beat_done,
      .check_bytes
  );

  always_comb begin
    beat_filled = beat_data;
    if (beat_index == LAST_BEAT) begin
      beat_filled[BEAT_WIDTH-1:FIRST_CHECK_BYTE*8] = check_bytes;
    end
  end

  assign lane_on = (link.tx_mode == TX_MODE_OFF) ? '0 : link.tx_lane_enable;

  um_lane_distributor u_lane_distributor (
      .clk,
      .rst_n,
      .block_word,
      .flit_word(slot_sending),
      .width(slot_width),
      .lane_active,
      .lane_source,
      .word_in_beat,
      .beat_data(beat_filled),
      .lane_on,
      .local_param(link.local_param),
      .phy_tx_data,
      .phy_tx_idle
  );

endmodule
