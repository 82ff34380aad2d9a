// Output stage of the transmit lanes. Each physical lane gets its alignment block, its share of the
// beat in hand (striped by active slot), or zero filler, scrambled with its own keystream, and the
// result is registered onto the PHY. A lane that is switched off is idle with zero data.
module um_lane_distributor
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic block_word,
    input logic flit_word,
    input link_width_e width,
    input logic [NUM_LANES-1:0] lane_active,
    input logic [NUM_LANES-1:0][1:0] lane_source,
    input logic [1:0] word_in_beat,
    input logic [BEAT_WIDTH-1:0] beat_data,
    input logic [NUM_LANES-1:0] lane_on,
    input param_block_t local_param,
    output logic [NUM_LANES-1:0][LANE_WIDTH-1:0] phy_tx_data,
    output logic [NUM_LANES-1:0] phy_tx_idle
);

  logic [NUM_LANES-1:0][LANE_WIDTH-1:0] keystream;
  logic [NUM_LANES-1:0][LANE_WIDTH-1:0] block;
  logic [NUM_LANES-1:0][LANE_WIDTH-1:0] striped;
  logic [NUM_LANES-1:0][LANE_WIDTH-1:0] lane_word;
  logic [NUM_LANES-1:0][LANE_WIDTH-1:0] data_q;
  logic [NUM_LANES-1:0] idle_q;

  // Beat byte that lands in byte n of a lane word: W * (8 * word + n) + slot
  function automatic logic [7:0] stripe_byte(input logic [BEAT_WIDTH-1:0] beat,
                                             input link_width_e lanes, input logic [1:0] slot,
                                             input logic [1:0] word, input logic [2:0] n);
    logic [BEAT_BYTES-1:0][7:0] beat_bytes;
    beat_bytes = beat;
    case (lanes)
      WIDTH_X4: return beat_bytes[{n, slot}];
      WIDTH_X2: return beat_bytes[{word[0], n, slot[0]}];
      default:  return beat_bytes[{word, n}];
    endcase
  endfunction

  for (genvar p = 0; p < NUM_LANES; p++) begin : g_lane
    um_scrambler u_scrambler (
        .clk,
        .rst_n,
        .restart(block_word),
        .lane_number(2'(p)),
        .keystream(keystream[p])
    );

    um_block_builder u_block_builder (
        .lane_number(2'(p)),
        .local_param,
        .block(block[p])
    );

    always_comb begin
      for (int unsigned n = 0; n < LANE_BYTES; n++) begin
        striped[p][8*n+:8] = stripe_byte(beat_data, width, lane_source[p], word_in_beat, 3'(n));
      end
    end

    always_comb begin
      if (block_word) begin
        lane_word[p] = block[p];
      end else if (flit_word && lane_active[p]) begin
        lane_word[p] = striped[p] ^ keystream[p];
      end else begin
        lane_word[p] = keystream[p];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        data_q[p] <= '0;
        idle_q[p] <= 1'b1;
      end else begin
        data_q[p] <= lane_on[p] ? lane_word[p] : '0;
        idle_q[p] <= !lane_on[p];
      end
    end

    // The flops reset only at the first edge, so the ports are gated to be idle from the first
    // cycle of reset as well
    assign phy_tx_data[p] = rst_n ? data_q[p] : '0;
    assign phy_tx_idle[p] = !rst_n || idle_q[p];
  end

endmodule
