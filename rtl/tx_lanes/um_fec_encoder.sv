// Check symbols of the three interleaved Reed-Solomon codewords, streamed over the flit beats.
// Each beat splits into three byte classes (beat byte j mod 3), and each class is folded by Horner's
// rule into the syndrome pair of the codeword it belongs to in that beat. With generator roots 1 and
// alpha the check symbols follow from the two message sums: p1 = (S0 + S1) / 3 and p0 = S0 + p1.
module um_fec_encoder
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [BEAT_WIDTH-1:0] beat_data,
    input logic [BEAT_INDEX_WIDTH-1:0] beat_index,
    // Beat leaves the encoder after this cycle
    input logic beat_done,
    // Flit bytes 250-255 for the beat in hand when it is beat 7
    output logic [FEC_BYTES-1:0][7:0] check_bytes
);

  localparam int unsigned CLASSES = FEC_CODEWORDS;
  localparam logic [BEAT_INDEX_WIDTH-1:0] LAST_BEAT = BEAT_INDEX_WIDTH'(BEATS_PER_FLIT - 1);
  localparam int unsigned FIRST_CHECK_BYTE = FEC_BYTE - (BEATS_PER_FLIT - 1) * BEAT_BYTES;
  localparam logic [7:0] ALPHA = 8'h02;
  // 1 / (alpha + 1) = alpha^230
  localparam logic [7:0] INVERSE_OF_THREE = 8'hF4;

  function automatic logic [7:0] gf_multiply(input logic [7:0] a, input logic [7:0] b);
    logic [7:0] product;
    logic [7:0] shifted;
    product = '0;
    shifted = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) begin
        product = product ^ shifted;
      end
      shifted = shifted[7] ? ({shifted[6:0], 1'b0} ^ GF_POLY[7:0]) : {shifted[6:0], 1'b0};
    end
    return product;
  endfunction

  function automatic logic [7:0] alpha_power(input int unsigned exponent);
    logic [7:0] value;
    value = 8'h01;
    for (int unsigned i = 0; i < exponent; i++) begin
      value = gf_multiply(value, ALPHA);
    end
    return value;
  endfunction

  // Last beat byte of each class and the class size
  function automatic int unsigned class_last_byte(input int unsigned byte_class);
    return ((BEAT_BYTES - 1 - byte_class) / CLASSES) * CLASSES + byte_class;
  endfunction

  function automatic int unsigned class_size(input int unsigned byte_class);
    return (BEAT_BYTES - 1 - byte_class) / CLASSES + 1;
  endfunction

  typedef struct packed {
    logic [7:0] sum;
    logic [7:0] weighted;
  } syndrome_t;

  logic [BEAT_WIDTH-1:0] message;
  syndrome_t [CLASSES-1:0] class_partial;
  syndrome_t [FEC_CODEWORDS-1:0] accumulated;
  syndrome_t [FEC_CODEWORDS-1:0] base;
  syndrome_t [FEC_CODEWORDS-1:0] updated;
  logic [1:0] beat_phase;
  logic [FEC_CODEWORDS-1:0][7:0] check_high;
  logic [FEC_CODEWORDS-1:0][7:0] check_low;

  // Check positions of beat 7 count as zero
  always_comb begin
    message = beat_data;
    if (beat_index == LAST_BEAT) begin
      message[BEAT_WIDTH-1:FIRST_CHECK_BYTE*8] = '0;
    end
  end

  // Class partial sums
  always_comb begin
    for (int unsigned r = 0; r < CLASSES; r++) begin
      class_partial[r] = '0;
      for (int unsigned j = r; j < BEAT_BYTES; j += CLASSES) begin
        class_partial[r].sum = class_partial[r].sum ^ message[8*j+:8];
        class_partial[r].weighted = class_partial[r].weighted ^
            gf_multiply(message[8*j+:8], alpha_power((class_last_byte(r) - j) / CLASSES));
      end
    end
  end

  // beat_index mod 3
  always_comb begin
    case (beat_index)
      3'd0, 3'd3, 3'd6: beat_phase = 2'd0;
      3'd1, 3'd4, 3'd7: beat_phase = 2'd1;
      default:          beat_phase = 2'd2;
    endcase
  end

  // Codeword c takes class (c + beat_index) mod 3 in this beat
  always_comb begin
    for (int unsigned c = 0; c < FEC_CODEWORDS; c++) begin
      base[c] = (beat_index == '0) ? '0 : accumulated[c];
      updated[c] = '0;
      for (int unsigned r = 0; r < CLASSES; r++) begin
        if (2'((r + c * 2) % CLASSES) == beat_phase) begin
          updated[c].sum = base[c].sum ^ class_partial[r].sum;
          updated[c].weighted = gf_multiply(base[c].weighted, alpha_power(class_size(r))) ^
              class_partial[r].weighted;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accumulated <= '0;
    end else if (beat_done) begin
      accumulated <= updated;
    end
  end

  // Check symbols
  always_comb begin
    for (int unsigned c = 0; c < FEC_CODEWORDS; c++) begin
      check_high[c] = gf_multiply(updated[c].sum ^ updated[c].weighted, INVERSE_OF_THREE);
      check_low[c]  = updated[c].sum ^ check_high[c];
    end
    check_bytes[0] = check_high[1];
    check_bytes[1] = check_high[2];
    check_bytes[2] = check_high[0];
    check_bytes[3] = check_low[1];
    check_bytes[4] = check_low[2];
    check_bytes[5] = check_low[0];
  end

endmodule
