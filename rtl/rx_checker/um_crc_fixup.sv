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

  logic [CRC_WIDTH-1:0] weight;
  logic [CRC_WIDTH-1:0] received_fix;
  logic [CRC_WIDTH-1:0] computed_fixed;
  logic [CRC_WIDTH-1:0] received_fixed;

  // Product of a byte value and a power of x, modulo P, in the reflected register
  function automatic logic [CRC_WIDTH-1:0] byte_times(input logic [7:0] value,
                                                      input logic [CRC_WIDTH-1:0] power);
    logic [CRC_WIDTH-1:0] term;
    logic [CRC_WIDTH-1:0] sum;
    term = power;
    sum  = '0;
    for (int bit_index = 7; bit_index >= 0; bit_index--) begin
      if (value[bit_index]) sum ^= term;
      term = (term >> 1) ^ (term[0] ? CRC64_POLY_REFLECTED : '0);
    end
    return sum;
  endfunction

  always_comb begin
    weight = '0;
    received_fix = '0;
    for (int codeword = 0; codeword < FEC_CODEWORDS; codeword++) begin
      if (result_fixed[codeword]) begin
        weight ^= byte_times(result_value[codeword], RX_CRC_FIXUP[result_position[codeword]]);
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
      computed_fixed <= crc_computed ^ weight;
      received_fixed <= crc_received ^ received_fix;
    end
  end

  assign crc_match = computed_fixed == received_fixed;

endmodule
