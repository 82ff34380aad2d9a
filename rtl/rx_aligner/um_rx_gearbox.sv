// Receive width gearbox. The aligned, descrambled lane words of the active slots are gathered into
// 256-bit beats, one beat per one, two or four words at x4, x2 and x1. Flit slots are framed from the block position exactly as the transmitter
// places them, and a slot is delivered only when it starts with the lanes ready and rx_enable set,
// after which all eight beats go out.
module um_rx_gearbox
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_LANES-1:0][LANE_WIDTH-1:0] aligned_word,
    // Position of the aligned words in the block period
    input logic [BLOCK_COUNTER_WIDTH-1:0] position,
    input link_width_e rx_width,
    input logic [NUM_LANES-1:0][1:0] physical_lane,
    input logic deliver,
    output logic beat_valid,
    output logic [BEAT_WIDTH-1:0] beat_data,
    output logic beat_first,
    output logic beat_last,
    output logic slot_active,
    // The next word belongs to the same flit
    output logic slot_continues
);

  localparam int unsigned SLOT_INDEX_WIDTH = 5;
  localparam logic [SLOT_INDEX_WIDTH-1:0] IDLE_SLOT_MASK = 5'd7;
  localparam logic [BEAT_INDEX_WIDTH-1:0] LAST_BEAT = BEAT_INDEX_WIDTH'(BEATS_PER_FLIT - 1);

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

  logic data_word;
  logic [SLOT_INDEX_WIDTH-1:0] word_index;
  logic boundary;
  logic start;

  // Slot held for the rest of the flit
  logic slot_flit;
  link_width_e slot_width;
  logic [SLOT_INDEX_WIDTH-1:0] slot_mask;
  logic [NUM_LANES-1:0][1:0] slot_physical;

  // Slot that applies to this word
  logic word_flit;
  link_width_e word_width;
  logic [SLOT_INDEX_WIDTH-1:0] word_mask;
  logic [NUM_LANES-1:0][1:0] word_physical;

  logic [BEAT_INDEX_WIDTH-1:0] beat_index;
  logic [1:0] word_in_beat;
  logic [NUM_LANES-1:0][LANE_WIDTH-1:0] slot_word;
  logic [BEAT_BYTES-1:0][7:0] partial;
  logic [BEAT_BYTES-1:0][7:0] merged;
  logic beat_complete;

  // Slot framing
  assign data_word = position != '0;
  assign word_index = position[SLOT_INDEX_WIDTH-1:0] - 1'b1;
  assign boundary = data_word && ((word_index & slot_mask) == '0);
  assign start = boundary && deliver && rx_width != WIDTH_NONE && ((word_index & slot_mask_of(
      rx_width
  )) == '0);

  always_comb begin
    if (boundary) begin
      word_flit     = start;
      word_width    = rx_width;
      word_mask     = slot_mask_of(rx_width);
      word_physical = physical_lane;
    end else begin
      word_flit     = slot_flit;
      word_width    = slot_width;
      word_mask     = slot_mask;
      word_physical = slot_physical;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_flit     <= 1'b0;
      slot_width    <= WIDTH_NONE;
      slot_mask     <= IDLE_SLOT_MASK;
      slot_physical <= '0;
    end else if (boundary) begin
      slot_flit     <= start;
      slot_width    <= rx_width;
      slot_mask     <= start ? slot_mask_of(rx_width) : IDLE_SLOT_MASK;
      slot_physical <= physical_lane;
    end else if (slot_active && !slot_continues) begin
      // The position may be resynchronized after a flit, so the next flit waits for a boundary
      slot_flit <= 1'b0;
      slot_mask <= IDLE_SLOT_MASK;
    end
  end

  // Place of the word in its flit
  always_comb begin
    case (word_width)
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

  // Word of each slot
  always_comb begin
    for (int s = 0; s < NUM_LANES; s++) begin
      slot_word[s] = aligned_word[word_physical[s]];
    end
  end

  // Beat byte m is slot byte n of word w: m = W * (8 * w + n) + slot
  always_comb begin
    merged = partial;
    for (int m = 0; m < BEAT_BYTES; m++) begin
      case (word_width)
        WIDTH_X4: merged[m] = slot_word[m%4][8*(m/4)+:8];
        WIDTH_X2: begin
          if (word_in_beat[0] == 1'(m / 16)) begin
            merged[m] = slot_word[m%2][8*((m/2)%8)+:8];
          end
        end
        default: begin
          if (word_in_beat == 2'(m / 8)) begin
            merged[m] = slot_word[0][8*(m%8)+:8];
          end
        end
      endcase
    end
  end

  assign beat_complete = data_word && word_flit && (word_in_beat == beat_mask_of(word_width));
  assign slot_active = word_flit && data_word;
  assign slot_continues = slot_active && ((word_index & word_mask) != word_mask);

  // The beat register doubles as the staging of a part beat. Consumers sample beat_data only with
  // beat_valid, in the cycle after its last word was merged, so it needs no copy of its own.
  always_ff @(posedge clk) begin
    partial <= merged;
  end

  assign beat_data = partial;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      beat_first <= 1'b0;
      beat_last  <= 1'b0;
    end else begin
      beat_valid <= beat_complete;
      beat_first <= beat_complete && beat_index == '0;
      beat_last  <= beat_complete && beat_index == LAST_BEAT;
    end
  end

endmodule
