// Decoder of the (72,64) Hsiao SECDED code.
// The syndrome is the stored check bits against those recomputed from the stored data. A
// syndrome equal to a data bit's column flips that bit, and one with a single bit set names a
// check bit, so both count as a corrected single error. Every other nonzero syndrome, which
// includes every double error because all columns have odd weight, is flagged uncorrectable and
// the data passes unchanged.
module um_secded_decode
  import um_secded_pkg::*;
(
    input  logic [ SECDED_DATA_WIDTH-1:0] data,
    input  logic [SECDED_CHECK_WIDTH-1:0] check,
    output logic [ SECDED_DATA_WIDTH-1:0] corrected_data,
    output logic                          single_error,
    output logic                          double_error
);

  logic [SECDED_CHECK_WIDTH-1:0] recomputed;
  logic [SECDED_CHECK_WIDTH-1:0] syndrome;
  logic [ SECDED_DATA_WIDTH-1:0] data_hit;
  logic                          check_hit;
  logic                          nonzero;

  um_secded_encode u_encode (
      .data (data),
      .check(recomputed)
  );

  assign syndrome = recomputed ^ check;

  // Locate
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < SECDED_DATA_WIDTH; bit_index++) begin
      data_hit[bit_index] = syndrome == SECDED_COLUMNS[bit_index];
    end
  end

  // Yosys read_slang has no $onehot, so the one-bit test is written out
  assign check_hit = nonzero & ((syndrome & (syndrome - 1'b1)) == '0);
  assign nonzero = |syndrome;

  // Correct and classify
  assign corrected_data = data ^ data_hit;
  assign single_error = (|data_hit) | check_hit;
  assign double_error = nonzero & ~single_error;

endmodule
