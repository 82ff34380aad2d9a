// CRC-64/XZ of flit bytes 0-241, one 256-bit beat per cycle, in two register stages.
// The beat matrix is pre-multiplied by the inverse of the 14-byte tail shift, so the
// accumulator after beat 7 (its bytes 242-255 fed as zero) is already the CRC register
// after byte 241. The final CRC is therefore on `crc` in the cycle after the last beat.
// A beat marked poisoned adds a constant to the running value, so the flit's CRC is wrong.
module um_crc64_pipe
  import um_pkg::*;
  import um_crc64_table_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    input  logic                  in_first,
    input  logic [BEAT_WIDTH-1:0] in_data,
    input  logic                  in_poison,
    output logic [          63:0] crc
);

  localparam int unsigned CRC_WIDTH = 64;
  localparam int unsigned SLICES = 4;
  localparam int unsigned SLICE_WIDTH = BEAT_WIDTH / SLICES;
  localparam logic [CRC_WIDTH-1:0] POISON = '1;

  logic [   SLICES-1:0][CRC_WIDTH-1:0] partial_next;
  logic [   SLICES-1:0][CRC_WIDTH-1:0] partial;
  logic                                partial_valid;
  logic                                partial_first;
  logic                                partial_poison;
  logic [CRC_WIDTH-1:0]                carry;
  logic [CRC_WIDTH-1:0]                accumulator_next;
  logic [CRC_WIDTH-1:0]                accumulator;

  // Stage 1, four slices of the beat matrix
  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int row = 0; row < CRC_WIDTH; row++) begin
        partial_next[slice][row] = ^(in_data[slice*SLICE_WIDTH+:SLICE_WIDTH]
                                     & CRC_BEAT_ROWS[row][slice*SLICE_WIDTH+:SLICE_WIDTH]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      partial_valid  <= 1'b0;
      partial_first  <= 1'b0;
      partial_poison <= 1'b0;
    end else begin
      partial_valid  <= in_valid;
      partial_first  <= in_first;
      partial_poison <= in_valid & in_poison;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      partial <= partial_next;
    end
  end

  // Stage 2, shift the running value by one beat and add the slices
  always_comb begin
    for (int row = 0; row < CRC_WIDTH; row++) begin
      carry[row] = ^(accumulator & CRC_SHIFT_ROWS[row]);
    end
    accumulator_next = partial_first ? CRC_FIRST_CONSTANT : carry;
    for (int slice = 0; slice < SLICES; slice++) begin
      accumulator_next ^= partial[slice];
    end
    if (partial_poison) begin
      accumulator_next ^= POISON;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accumulator <= '0;
    end else if (partial_valid) begin
      accumulator <= accumulator_next;
    end
  end

  assign crc = accumulator_next ^ CRC64_XOR_OUT;

endmodule
