// Double flit buffer of flops with corrected read-out
//
// Raw beats are written into the half given by the writer while the other half drains. A
// half becomes readable when its correction (position and value per codeword) is loaded, and
// the read register is loaded with the corrected beat at the next read position. A half is
// released beat by beat, so the next flit but one may start writing a half whose last beats are
// still unread.
module um_fec_flit_buffer
  import um_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    // Raw beat write
    input  logic                                         write_enable,
    input  logic                                         write_half,
    input  logic [            BEAT_INDEX_WIDTH-1:0]      write_beat,
    input  logic [                  BEAT_WIDTH-1:0]      write_data,
    // Raw header and directory bytes of one half
    input  logic                                         peek_half,
    output logic [HEADER_BYTES+LINK_CTRL_BYTES-1:0][7:0] peek_header,
    output logic [                 MAX_RECORDS-1:0][7:0] peek_directory,
    // Correction of a complete flit
    input  logic                                         correction_load,
    input  logic                                         correction_half,
    input  logic [               FEC_CODEWORDS-1:0]      correction_fixed,
    input  logic [               FEC_CODEWORDS-1:0][7:0] correction_position,
    input  logic [               FEC_CODEWORDS-1:0][7:0] correction_value,
    // Corrected beat read
    output logic                                         read_valid,
    input  logic                                         read_ready,
    output logic [                  BEAT_WIDTH-1:0]      read_data,
    output logic                                         read_first,
    output logic                                         read_last
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned LANE_BYTE_WIDTH = $clog2(BEAT_BYTES);
  localparam int unsigned LAST_BEAT = BEATS_PER_FLIT - 1;
  localparam int unsigned HEADER_FIELD_BYTES = HEADER_BYTES + LINK_CTRL_BYTES;
  localparam int unsigned DIRECTORY_BEAT = DIRECTORY_TOP_BYTE / BEAT_BYTES;
  localparam int unsigned DIRECTORY_TOP_LANE_BYTE = DIRECTORY_TOP_BYTE % BEAT_BYTES;

  typedef struct packed {
    logic [HALVES-1:0]           half_ready;
    logic                        half;
    logic [BEAT_INDEX_WIDTH-1:0] beat;
  } read_state_t;

  logic        [          HALVES-1:0][BEATS_PER_FLIT-1:0][BEAT_WIDTH-1:0] store;
  logic        [          HALVES-1:0]                                     half_ready;
  logic        [          HALVES-1:0][ FEC_CODEWORDS-1:0]                 half_fixed;
  logic        [          HALVES-1:0][ FEC_CODEWORDS-1:0][           7:0] half_position;
  logic        [          HALVES-1:0][ FEC_CODEWORDS-1:0][           7:0] half_value;
  logic                                                                   read_half;
  logic        [BEAT_INDEX_WIDTH-1:0]                                     read_beat;
  logic                                                                   read_take;
  logic                                                                   next_half;
  logic        [BEAT_INDEX_WIDTH-1:0]                                     next_beat;
  logic        [   FEC_CODEWORDS-1:0]                                     next_fixed;
  logic        [   FEC_CODEWORDS-1:0][               7:0]                 next_position;
  logic        [   FEC_CODEWORDS-1:0][               7:0]                 next_value;
  logic        [      BEAT_WIDTH-1:0]                                     next_raw;
  logic        [      BEAT_WIDTH-1:0]                                     next_correction;
  logic        [      BEAT_WIDTH-1:0]                                     read_data_q;
  logic        [          HALVES-1:0]                                     ready_set;
  logic        [          HALVES-1:0]                                     ready_clear;
  logic                                                                   read_idle;
  logic                                                                   read_misdirected;
  read_state_t                                                            read_state;
  read_state_t                                                            read_next;

  // Raw store
  always_ff @(posedge clk) begin
    if (write_enable) begin
      store[write_half][write_beat] <= write_data;
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < HEADER_FIELD_BYTES; index++) begin
      peek_header[index] = store[peek_half][0][8*index+:8];
    end
    for (int unsigned record = 0; record < MAX_RECORDS; record++) begin
      peek_directory[record] =
          store[peek_half][DIRECTORY_BEAT][8*(DIRECTORY_TOP_LANE_BYTE-record)+:8];
    end
  end

  // Corrections and readiness per half
  always_ff @(posedge clk) begin
    if (correction_load) begin
      half_fixed[correction_half] <= correction_fixed;
      half_position[correction_half] <= correction_position;
      half_value[correction_half] <= correction_value;
    end
  end

  assign read_take = read_valid && read_ready;

  always_comb begin
    ready_set = '0;
    ready_clear = '0;
    ready_set[correction_half] = correction_load;
    ready_clear[read_half] = read_take && read_last;
  end

  // Read position. Flits are read in the order they were written, so a ready half is always
  // the one being read or the next, and with no half ready the reader waits at beat 0.
  assign read_idle = half_ready == '0;
  assign read_misdirected = !half_ready[read_half] && half_ready[!read_half];

  // The read state is voted, because a flipped bit while both halves are ready would swap the
  // beats of two flits that have good verdicts. The steering above still repairs an upset that
  // gets past the vote.
  always_comb begin
    read_next.half_ready = (half_ready & ~ready_clear) | ready_set;
    read_next.half = read_half;
    read_next.beat = read_beat;
    if (read_take) begin
      read_next.beat = read_beat + 1'b1;
      if (read_last) read_next.half = !read_half;
    end else if (read_idle) begin
      read_next.beat = '0;
    end else if (read_misdirected) begin
      read_next.half = !read_half;
    end
  end

  um_vote_reg #(
      .WIDTH($bits(read_state_t))
  ) u_read_state (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (read_next),
      .q   (read_state)
  );

  assign half_ready = read_state.half_ready;
  assign read_half  = read_state.half;
  assign read_beat  = read_state.beat;

  // Corrected read register
  //
  // The register takes the beat at the next read position, which is the voted state's next
  // value, so the output ports see a flop instead of the vote and the 16-way beat select. A
  // write or correction that lands in the same cycle is taken from its inputs, and during reset
  // the position is the reset state's.
  assign next_half  = rst_n && read_next.half;
  assign next_beat  = rst_n ? read_next.beat : '0;

  always_comb begin
    next_fixed    = half_fixed[next_half];
    next_position = half_position[next_half];
    next_value    = half_value[next_half];
    if (correction_load && correction_half == next_half) begin
      next_fixed    = correction_fixed;
      next_position = correction_position;
      next_value    = correction_value;
    end

    next_correction = '0;
    for (int unsigned lane_byte = 0; lane_byte < BEAT_BYTES; lane_byte++) begin
      for (int unsigned codeword = 0; codeword < FEC_CODEWORDS; codeword++) begin
        if (next_fixed[codeword] &&
            next_position[codeword] == {next_beat, LANE_BYTE_WIDTH'(lane_byte)}) begin
          next_correction[8*lane_byte+:8] |= next_value[codeword];
        end
      end
    end

    next_raw = store[next_half][next_beat];
    if (write_enable && write_half == next_half && write_beat == next_beat) begin
      next_raw = write_data;
    end
  end

  always_ff @(posedge clk) begin
    read_data_q <= next_raw ^ next_correction;
  end

  assign read_valid = half_ready[read_half];
  assign read_data  = read_data_q;
  assign read_first = read_beat == '0;
  assign read_last  = read_beat == BEAT_INDEX_WIDTH'(LAST_BEAT);

endmodule
