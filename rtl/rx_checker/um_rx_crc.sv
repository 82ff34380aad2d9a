// CRC-64/XZ of the raw flit bytes 0-241, one 256-bit beat per cycle in three register stages.
// Stage one folds the beat through the beat matrix, stage two shifts the running register by
// one beat and adds it, and stage three takes back the 14 zero bytes that beat 7 ran past the
// CRC range. The result and the received CRC field are ready in the cycle of the decoder's result
// and stay until the next flit's.
module um_rx_crc
  import um_pkg::*;
  import um_rx_crc_table_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  raw_valid,
    input  logic                  raw_first,
    input  logic                  raw_last,
    input  logic [BEAT_WIDTH-1:0] raw_data,
    output logic [          63:0] crc_computed,
    output logic [          63:0] crc_received
);

  localparam int unsigned CRC_WIDTH = 64;
  localparam int unsigned SLICES = 4;
  localparam int unsigned SLICE_WIDTH = BEAT_WIDTH / SLICES;
  localparam int unsigned LAST_BEAT_COVERED = (CRC_COVERED_BYTES % BEAT_BYTES) * 8;
  localparam int unsigned CRC_FIELD_LOW = (CRC_BYTE % BEAT_BYTES) * 8;

  logic [BEAT_WIDTH-1:0]                covered;
  logic [    SLICES-1:0][CRC_WIDTH-1:0] partial_next;
  logic [    SLICES-1:0][CRC_WIDTH-1:0] partial;
  logic                                 partial_valid;
  logic                                 partial_first;
  logic                                 partial_last;
  logic [ CRC_WIDTH-1:0]                shifted;
  logic [ CRC_WIDTH-1:0]                accumulator_next;
  logic [ CRC_WIDTH-1:0]                accumulator;
  logic                                 accumulator_last;
  logic [ CRC_WIDTH-1:0]                received_field;
  logic [ CRC_WIDTH-1:0]                untailed;

  // Bytes past the CRC range in the last beat count as zero
  always_comb begin
    covered = raw_data;
    if (raw_last) begin
      covered[BEAT_WIDTH-1:LAST_BEAT_COVERED] = '0;
    end
  end

  // Stage 1, beat matrix in four slices
  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int row = 0; row < CRC_WIDTH; row++) begin
        partial_next[slice][row] = ^(covered[slice*SLICE_WIDTH+:SLICE_WIDTH]
                                     & RX_CRC_BEAT_ROWS[row][slice*SLICE_WIDTH+:SLICE_WIDTH]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      partial_valid <= 1'b0;
      partial_first <= 1'b0;
      partial_last  <= 1'b0;
    end else begin
      partial_valid <= raw_valid;
      partial_first <= raw_first;
      partial_last  <= raw_last;
    end
  end

  always_ff @(posedge clk) begin
    if (raw_valid) begin
      partial <= partial_next;
    end
    if (raw_valid && raw_last) begin
      received_field <= raw_data[CRC_FIELD_LOW+:CRC_WIDTH];
    end
  end

  // Stage 2, running register
  always_comb begin
    for (int row = 0; row < CRC_WIDTH; row++) begin
      shifted[row] = ^(accumulator & RX_CRC_SHIFT_ROWS[row]);
    end
    accumulator_next = partial_first ? RX_CRC_FIRST_CONSTANT : shifted;
    for (int slice = 0; slice < SLICES; slice++) begin
      accumulator_next ^= partial[slice];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accumulator_last <= 1'b0;
    end else begin
      accumulator_last <= partial_valid && partial_last;
    end
  end

  always_ff @(posedge clk) begin
    if (partial_valid) begin
      accumulator <= accumulator_next;
    end
  end

  // Stage 3, back over the tail and final XOR
  always_comb begin
    for (int row = 0; row < CRC_WIDTH; row++) begin
      untailed[row] = ^(accumulator & RX_CRC_TAIL_ROWS[row]);
    end
  end

  always_ff @(posedge clk) begin
    if (accumulator_last) begin
      crc_computed <= untailed ^ CRC64_XOR_OUT;
      crc_received <= received_field;
    end
  end

endmodule
