// Linear CRC fix-up for the FEC corrections of one flit.
// A byte error e at flit byte p changes the register after byte 241 by e(x) x^(8(249-p)) mod P,
// so each correction adds the table power of its position times its value. Corrections in the
// CRC field go to the received value instead. Both sums are registered and compared a cycle
// after the result.
module um_crc_fixup
  import um_pkg::*;
  import um_rx_crc_table_pkg::*;
(
    input  logic                          clk,
    input  logic                          result_valid,
    input  logic [FEC_CODEWORDS-1:0]      result_fixed,
    input  logic [FEC_CODEWORDS-1:0][7:0] result_position,
    input  logic [FEC_CODEWORDS-1:0][7:0] result_value,
    input  logic [             63:0]      crc_computed,
    input  logic [             63:0]      crc_received,
    output logic                          crc_match
);

  localparam int unsigned CRC_WIDTH = 64;
  localparam int unsigned TERM_COUNT = CRC_WIDTH * FEC_CODEWORDS;

  typedef logic [CRC_WIDTH-1:0][CRC_WIDTH-1:0][7:0] value_masks_t;

  // Entry [i][j] holds the value bits whose product term sends power bit j to register bit i
  function automatic value_masks_t build_value_masks();
    value_masks_t masks;
    logic [CRC_WIDTH-1:0] term;
    for (int power_bit = 0; power_bit < CRC_WIDTH; power_bit++) begin
      term = '0;
      term[power_bit] = 1'b1;
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        for (int crc_bit = 0; crc_bit < CRC_WIDTH; crc_bit++) begin
          masks[crc_bit][power_bit][bit_index] = term[crc_bit];
        end
        term = (term >> 1) ^ (term[0] ? CRC64_POLY_REFLECTED : '0);
      end
    end
    return masks;
  endfunction

  localparam value_masks_t VALUE_MASKS = build_value_masks();

  logic [FEC_CODEWORDS-1:0][CRC_WIDTH-1:0] power;
  logic [    CRC_WIDTH-1:0][ TERM_COUNT:0] column;
  logic [    CRC_WIDTH-1:0]                received_fix;
  logic [    CRC_WIDTH-1:0]                computed_fixed;
  logic [    CRC_WIDTH-1:0]                received_fixed;

  // Table look-up
  always_comb begin
    for (int codeword = 0; codeword < FEC_CODEWORDS; codeword++) begin
      power[codeword] = result_fixed[codeword] ? RX_CRC_FIXUP[result_position[codeword]] : '0;
    end
  end

  // The position arrives late and its table look-up is deep, so the product is not formed by
  // shifting the power. Each power bit is gated instead by a parity of value bits, which
  // settles during the look-up, and every register bit is one flat parity of those gates.
  for (genvar crc_bit = 0; crc_bit < CRC_WIDTH; crc_bit++) begin : g_column
    assign column[crc_bit][TERM_COUNT] = crc_computed[crc_bit];
    for (genvar codeword = 0; codeword < FEC_CODEWORDS; codeword++) begin : g_codeword
      always_comb begin
        for (int power_bit = 0; power_bit < CRC_WIDTH; power_bit++) begin
          column[crc_bit][CRC_WIDTH*codeword+power_bit] = power[codeword][power_bit]
              & ^(result_value[codeword] & VALUE_MASKS[crc_bit][power_bit]);
        end
      end
    end
  end

  // CRC field corrections
  always_comb begin
    received_fix = '0;
    for (int codeword = 0; codeword < FEC_CODEWORDS; codeword++) begin
      if (result_fixed[codeword]) begin
        for (int field_byte = 0; field_byte < CRC_BYTES; field_byte++) begin
          if (result_position[codeword] == 8'(CRC_BYTE + field_byte)) begin
            received_fix[8*field_byte+:8] ^= result_value[codeword];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid) begin
      for (int crc_bit = 0; crc_bit < CRC_WIDTH; crc_bit++) begin
        computed_fixed[crc_bit] <= ^column[crc_bit];
      end
      received_fixed <= crc_received ^ received_fix;
    end
  end

  assign crc_match = computed_fixed == received_fixed;

endmodule
