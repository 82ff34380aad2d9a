// Release check of the message unpacker.
// We run a second CRC-64 over bytes 0 to 241 of every released flit as its beats are taken, and
// compare it with the flit's own CRC field, and the record count and directory that came with
// beat 0 with the flit bytes they were decoded from. The header must also carry the payload type
// and the next number of our own count, and the first and last marks must fall where our beat
// count puts them. The verdict is given two cycles after beat 7 is taken. A good one moves the
// tag of the next flit to judge, and a bad one, or a decode error from the parser, fails the
// check until the session restarts.
module um_release_check
  import um_pkg::*;
  import um_unpack_pkg::*;
  import um_crc64_table_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                beat_valid,
    input  logic       [        BEAT_WIDTH-1:0] beat_data,
    input  logic                                beat_first,
    input  logic                                beat_last,
    input  logic       [RECORD_COUNT_WIDTH-1:0] record_count,
    input  directory_t                          directory,
    input  logic                                decode_error,
    input  logic                                restart,
    output logic                                flit_start,
    output logic                                verdict_pass,
    output logic                                verdict_fail,
    output logic       [    FLIT_TAG_WIDTH-1:0] judge_tag,
    output logic                                failed,
    output logic                                idle
);

  localparam int unsigned CRC_WIDTH = 64;
  localparam int unsigned SLICES = 4;
  localparam int unsigned SLICE_WIDTH = BEAT_WIDTH / SLICES;
  localparam int unsigned LAST_BEAT_COVERED = (CRC_COVERED_BYTES % BEAT_BYTES) * 8;
  localparam int unsigned CRC_FIELD_LOW = (CRC_BYTE % BEAT_BYTES) * 8;
  localparam int unsigned DIRECTORY_TOP_OFFSET = DIRECTORY_TOP_BYTE % BEAT_BYTES;
  localparam logic [BEAT_INDEX_WIDTH-1:0] LAST_BEAT = BEAT_INDEX_WIDTH'(BEATS_PER_FLIT - 1);

  // A flipped flag here would judge a flit that never ended or skip one, which moves the commits
  // of the wrong flit, and a flipped number would fail every later flit, so the control bits sit
  // in one vote register.
  typedef struct packed {
    logic [SEQ_WIDTH-1:0]        expected_seq;
    logic [BEAT_INDEX_WIDTH-1:0] beat;
    logic                        partial_valid;
    logic                        partial_first;
    logic                        partial_last;
    logic                        judging;
    logic [FLIT_TAG_WIDTH-1:0]   judge_tag;
    logic                        failed;
  } control_t;

  control_t                                           control;
  control_t                                           control_next;
  logic         [BEAT_INDEX_WIDTH-1:0]                beat;
  logic                                               first_beat;
  logic                                               last_beat;

  logic         [      BEAT_WIDTH-1:0]                covered;
  logic         [          SLICES-1:0][CRC_WIDTH-1:0] partial_next;
  logic         [          SLICES-1:0][CRC_WIDTH-1:0] partial;
  logic         [       CRC_WIDTH-1:0]                carry;
  logic         [       CRC_WIDTH-1:0]                accumulator_next;
  logic         [       CRC_WIDTH-1:0]                accumulator;
  logic         [       CRC_WIDTH-1:0]                crc_field;

  flit_header_t                                       header;
  directory_t                                         directory_sent;
  directory_t                                         directory_bytes;
  logic                                               header_error;
  logic                                               mark_error;
  logic                                               mark_error_seen;
  logic                                               sideband_error;
  logic                                               crc_good;

  assign beat       = control.beat;
  assign first_beat = beat_valid && beat == '0;
  assign last_beat  = beat_valid && beat == LAST_BEAT;
  assign flit_start = first_beat;

  // Stage 1, beat matrix
  // The sequencer's tables expect bytes 242 to 255 of beat 7 as zero.
  always_comb begin
    covered = beat_data;
    if (beat == LAST_BEAT) begin
      covered[BEAT_WIDTH-1:LAST_BEAT_COVERED] = '0;
    end
  end

  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int row = 0; row < CRC_WIDTH; row++) begin
        partial_next[slice][row] = ^(covered[slice*SLICE_WIDTH+:SLICE_WIDTH]
                                     & CRC_BEAT_ROWS[row][slice*SLICE_WIDTH+:SLICE_WIDTH]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      partial <= partial_next;
    end
  end

  // Header, marks and sideband against the flit bytes
  // The hold buffer releases payload flits only, in order from 0 in each session, and a retrain
  // keeps the released ones, so the header number must equal our count of flits since the restart.
  assign header = beat_data[$bits(flit_header_t)-1:0];
  assign mark_error = beat_first != (beat == '0) || beat_last != (beat == LAST_BEAT);

  always_comb begin
    for (int record = 0; record < MAX_RECORDS; record++) begin
      directory_bytes[record] = beat_data[8*(DIRECTORY_TOP_OFFSET-record)+:8];
    end
  end

  always_ff @(posedge clk) begin
    if (first_beat) begin
      directory_sent <= directory;
      header_error <= header.record_count != record_count || header.flit_type != FLIT_PAYLOAD ||
          header.seq != control.expected_seq;
      mark_error_seen <= mark_error;
    end else if (beat_valid) begin
      mark_error_seen <= mark_error_seen || mark_error;
    end
    if (last_beat) begin
      sideband_error <= header_error || mark_error_seen || mark_error ||
          directory_sent != directory_bytes;
      crc_field <= beat_data[CRC_FIELD_LOW+:CRC_WIDTH];
    end
  end

  // Stage 2, running register
  always_comb begin
    for (int row = 0; row < CRC_WIDTH; row++) begin
      carry[row] = ^(accumulator & CRC_SHIFT_ROWS[row]);
    end
    accumulator_next = control.partial_first ? CRC_FIRST_CONSTANT : carry;
    for (int slice = 0; slice < SLICES; slice++) begin
      accumulator_next ^= partial[slice];
    end
  end

  always_ff @(posedge clk) begin
    if (control.partial_valid) begin
      accumulator <= accumulator_next;
    end
  end

  // Verdict
  // Flits after a failed one are still judged, so a later mismatch is reported too, but none
  // of them passes. A decode error comes at the earliest when its flit's plan reaches the head of
  // the plan FIFO, which is after the verdict of the flit before, and it fails the flit
  // through the registered flag.
  assign crc_good = (accumulator ^ CRC64_XOR_OUT) == crc_field;
  assign verdict_pass = control.judging && crc_good && !sideband_error && !control.failed;
  assign verdict_fail = control.judging && !(crc_good && !sideband_error);

  // Control
  always_comb begin
    control_next = control;
    control_next.partial_valid = beat_valid;
    control_next.partial_first = first_beat;
    control_next.partial_last = last_beat;
    control_next.judging = control.partial_valid && control.partial_last;
    if (beat_valid) begin
      control_next.beat = beat + BEAT_INDEX_WIDTH'(1);
    end
    if (first_beat) begin
      control_next.expected_seq = control.expected_seq + SEQ_WIDTH'(1);
    end
    if (verdict_pass) begin
      control_next.judge_tag = control.judge_tag + FLIT_TAG_WIDTH'(1);
    end
    if (verdict_fail || decode_error) begin
      control_next.failed = 1'b1;
    end
    if (restart) begin
      control_next = '0;
    end
  end

  um_vote_reg #(
      .WIDTH($bits(control_t))
  ) u_control (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (control_next),
      .q   (control)
  );

  assign judge_tag = control.judge_tag;
  assign failed = control.failed;
  assign idle = !(control.partial_valid && control.partial_last) && !control.judging;

endmodule
