// Streaming syndromes of the three interleaved codewords
//
// Each raw beat is weighted byte by byte with alpha^degree of that byte in its codeword, and
// the weighted bytes and the plain bytes are folded per codeword into one registered partial
// sum per beat. The next cycle adds the partial sum to the running sum, which restarts on beat
// index 0, so the final S0 and S1 appear one cycle after the beat marked last.
module um_rs_syndrome
  import um_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             beat_valid,
    input  logic [      BEAT_WIDTH-1:0]      beat_data,
    input  logic                             beat_last,
    input  logic [BEAT_INDEX_WIDTH-1:0]      beat_index,
    output logic                             syndrome_valid,
    output logic [   FEC_CODEWORDS-1:0][7:0] syndrome_s0,
    output logic [   FEC_CODEWORDS-1:0][7:0] syndrome_s1
);

  localparam int unsigned FIELD_ORDER = 255;

  typedef logic [BEATS_PER_FLIT-1:0][BEAT_BYTES-1:0][7:0] weight_table_t;
  typedef logic [BEATS_PER_FLIT-1:0][BEAT_BYTES-1:0][1:0] member_table_t;

  function automatic logic [7:0] gf_multiply(input logic [7:0] left, input logic [7:0] right);
    logic [7:0] product;
    logic [7:0] shifted;
    product = 8'd0;
    shifted = left;
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      if (right[bit_index]) product ^= shifted;
      shifted = {shifted[6:0], 1'b0} ^ (shifted[7] ? GF_POLY[7:0] : 8'd0);
    end
    return product;
  endfunction

  function automatic logic [7:0] alpha_power(input int unsigned exponent);
    logic [7:0] power;
    power = 8'd1;
    for (int unsigned step = 0; step < exponent % FIELD_ORDER; step++) begin
      power = gf_multiply(power, 8'd2);
    end
    return power;
  endfunction

  // Flit byte k sits at index k/3 of codeword k mod 3, whose first byte has the highest degree
  function automatic weight_table_t build_weight_table();
    weight_table_t table_value;
    int unsigned   flit_byte;
    int unsigned   codeword;
    int unsigned   length;
    for (int unsigned beat = 0; beat < BEATS_PER_FLIT; beat++) begin
      for (int unsigned lane_byte = 0; lane_byte < BEAT_BYTES; lane_byte++) begin
        flit_byte = beat * BEAT_BYTES + lane_byte;
        codeword = flit_byte % FEC_CODEWORDS;
        length = (FLIT_BYTES - codeword + FEC_CODEWORDS - 1) / FEC_CODEWORDS;
        table_value[beat][lane_byte] = alpha_power(length - 1 - flit_byte / FEC_CODEWORDS);
      end
    end
    return table_value;
  endfunction

  function automatic member_table_t build_member_table();
    member_table_t table_value;
    for (int unsigned beat = 0; beat < BEATS_PER_FLIT; beat++) begin
      for (int unsigned lane_byte = 0; lane_byte < BEAT_BYTES; lane_byte++) begin
        table_value[beat][lane_byte] = 2'((beat * BEAT_BYTES + lane_byte) % FEC_CODEWORDS);
      end
    end
    return table_value;
  endfunction

  localparam weight_table_t WEIGHT = build_weight_table();
  localparam member_table_t MEMBER = build_member_table();

  logic [FEC_CODEWORDS-1:0][7:0] beat_s0;
  logic [FEC_CODEWORDS-1:0][7:0] beat_s1;
  logic                          partial_valid;
  logic                          partial_first;
  logic                          partial_last;
  logic [FEC_CODEWORDS-1:0][7:0] partial_s0;
  logic [FEC_CODEWORDS-1:0][7:0] partial_s1;
  logic [FEC_CODEWORDS-1:0][7:0] running_s0;
  logic [FEC_CODEWORDS-1:0][7:0] running_s1;
  logic [FEC_CODEWORDS-1:0][7:0] sum_s0;
  logic [FEC_CODEWORDS-1:0][7:0] sum_s1;

  // Per-beat partial sums
  always_comb begin
    beat_s0 = '0;
    beat_s1 = '0;
    for (int unsigned lane_byte = 0; lane_byte < BEAT_BYTES; lane_byte++) begin
      for (int unsigned codeword = 0; codeword < FEC_CODEWORDS; codeword++) begin
        if (MEMBER[beat_index][lane_byte] == 2'(codeword)) begin
          beat_s0[codeword] ^= beat_data[8*lane_byte+:8];
          beat_s1[codeword] ^= gf_multiply(
              beat_data[8*lane_byte+:8], WEIGHT[beat_index][lane_byte]
          );
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      partial_valid <= 1'b0;
      partial_first <= 1'b0;
      partial_last  <= 1'b0;
    end else begin
      partial_valid <= beat_valid;
      partial_first <= beat_index == '0;
      partial_last  <= beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      partial_s0 <= beat_s0;
      partial_s1 <= beat_s1;
    end
  end

  // Running sums, restarted by the first beat
  always_comb begin
    for (int unsigned codeword = 0; codeword < FEC_CODEWORDS; codeword++) begin
      sum_s0[codeword] = partial_s0[codeword] ^ (partial_first ? 8'd0 : running_s0[codeword]);
      sum_s1[codeword] = partial_s1[codeword] ^ (partial_first ? 8'd0 : running_s1[codeword]);
    end
  end

  always_ff @(posedge clk) begin
    if (partial_valid) begin
      running_s0 <= sum_s0;
      running_s1 <= sum_s1;
    end
  end

  assign syndrome_valid = partial_valid && partial_last;
  assign syndrome_s0 = sum_s0;
  assign syndrome_s1 = sum_s1;

endmodule
