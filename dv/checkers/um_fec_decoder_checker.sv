// Assertions on the FEC decoder: input framing, result timing, buffer occupancy, beat handshake
module um_fec_decoder_checker
  import um_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          in_valid,
    input logic [   BEAT_WIDTH-1:0]      in_data,
    input logic                          in_first,
    input logic                          in_last,
    input logic                          raw_valid,
    input logic [   BEAT_WIDTH-1:0]      raw_data,
    input logic                          raw_first,
    input logic                          raw_last,
    input logic                          result_valid,
    input logic [FEC_CODEWORDS-1:0]      result_fixed,
    input logic [FEC_CODEWORDS-1:0][7:0] result_position,
    input logic [FEC_CODEWORDS-1:0][7:0] result_value,
    input logic                          beat_valid,
    input logic                          beat_ready,
    input logic [   BEAT_WIDTH-1:0]      beat_data,
    input logic                          beat_first,
    input logic                          beat_last
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned LAST_BEAT = BEATS_PER_FLIT - 1;
  localparam int unsigned RESULT_LATENCY = 3;

  // Occupancy model, kept from the port signals alone
  logic                                            in_flit;
  logic [BEAT_INDEX_WIDTH-1:0]                     in_count;
  logic [BEAT_INDEX_WIDTH-1:0]                     in_beat;
  logic                                            write_half;
  logic                                            read_half;
  logic [BEAT_INDEX_WIDTH-1:0]                     read_beat;
  logic [          HALVES-1:0][BEATS_PER_FLIT-1:0] slot_full;
  logic [                 1:0]                     results_waiting;
  logic                                            beat_take;
  logic                                            same_slot_taken;

  assign in_beat = in_first ? '0 : in_count;
  assign beat_take = beat_valid && beat_ready;
  assign same_slot_taken = beat_take && read_half == write_half && read_beat == in_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flit <= 1'b0;
      in_count <= '0;
      write_half <= 1'b0;
      read_half <= 1'b0;
      read_beat <= '0;
      slot_full <= '0;
      results_waiting <= '0;
    end else begin
      if (in_valid) begin
        in_flit  <= !in_last;
        in_count <= in_beat + 1'b1;
        if (in_last) write_half <= !write_half;
      end
      if (beat_take) begin
        read_beat <= read_beat + 1'b1;
        slot_full[read_half][read_beat] <= 1'b0;
        if (beat_last) read_half <= !read_half;
      end
      if (in_valid) slot_full[write_half][in_beat] <= 1'b1;
      results_waiting <= results_waiting + 2'(result_valid) - 2'(beat_take && beat_last);
    end
  end

  // Checks start after a reset of two cycles
  /* verilator lint_off UNUSEDSIGNAL */
  logic reset_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic checking;

  um_reset_seen u_reset_seen (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen),
      .checking(checking)
  );

  // Input framing
  a_first_starts_flit :
  assert property (@(posedge clk) disable iff (!checking) in_valid && in_first |-> !in_flit);
  a_beat_inside_flit :
  assert property (@(posedge clk) disable iff (!checking) in_valid && !in_first |-> in_flit);
  a_last_is_beat_seven :
  assert property (@(posedge clk) disable iff (!checking)
      in_valid |-> in_last == (in_beat == BEAT_INDEX_WIDTH'(LAST_BEAT)));

  // Raw tap
  a_raw_tap :
  assert property (@(posedge clk) disable iff (!checking)
      raw_valid == in_valid && (!in_valid ||
      (raw_data == in_data && raw_first == in_first && raw_last == in_last)));

  // One result per flit, a fixed time after its last raw beat
  a_result_after_last :
  assert property (@(posedge clk) disable iff (!checking)
      in_valid && in_last |-> ##RESULT_LATENCY result_valid);
  a_result_only_after_last :
  assert property (@(posedge clk) disable iff (!checking) result_valid |-> $past(
      in_valid && in_last, RESULT_LATENCY
  ));

  // A correction names a byte of its own codeword; no correction carries a value of zero
  for (genvar codeword = 0; codeword < FEC_CODEWORDS; codeword++) begin : g_result
    a_fixed_in_codeword :
    assert property (@(posedge clk) disable iff (!checking)
        result_valid && result_fixed[codeword] |->
        32'(result_position[codeword]) % FEC_CODEWORDS == codeword &&
        result_value[codeword] != 8'd0);
    a_unfixed_is_zero :
    assert property (@(posedge clk) disable iff (!checking)
        result_valid && !result_fixed[codeword] |->
        result_value[codeword] == 8'd0 && result_position[codeword] == 8'd0);
  end

  // Buffer: a beat never lands on a slot whose earlier beat is still untaken
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!checking)
      in_valid |-> !slot_full[write_half][in_beat] || same_slot_taken);
  a_results_fit_buffer :
  assert property (@(posedge clk) disable iff (!checking) results_waiting <= 2'(HALVES));

  // Corrected beats: in flit order, from the cycle of their result on, held until taken
  a_beat_after_result :
  assert property (@(posedge clk) disable iff (!checking)
      beat_valid |-> results_waiting != '0 || result_valid);
  a_beat_framing :
  assert property (@(posedge clk) disable iff (!checking)
      beat_valid |-> beat_first == (read_beat == '0) &&
      beat_last == (read_beat == BEAT_INDEX_WIDTH'(LAST_BEAT)));
  a_beat_slot_written :
  assert property (@(posedge clk) disable iff (!checking)
      beat_valid |-> slot_full[read_half][read_beat]);
  a_beat_stable :
  assert property (@(posedge clk) disable iff (!checking)
      beat_valid && !beat_ready |=> beat_valid && $stable(
      beat_data
  ) && $stable(
      beat_first
  ) && $stable(
      beat_last
  ));

endmodule

bind um_fec_decoder um_fec_decoder_checker u_checker (
    .clk,
    .rst_n,
    .in_valid(beat_in.valid),
    .in_data(beat_in.data),
    .in_first(beat_in.first),
    .in_last(beat_in.last),
    .raw_valid(fec_out.raw_valid),
    .raw_data(fec_out.raw_data),
    .raw_first(fec_out.raw_first),
    .raw_last(fec_out.raw_last),
    .result_valid(fec_out.result_valid),
    .result_fixed(fec_out.result_fixed),
    .result_position(fec_out.result_position),
    .result_value(fec_out.result_value),
    .beat_valid(fec_out.beat_valid),
    .beat_ready(fec_out.beat_ready),
    .beat_data(fec_out.beat_data),
    .beat_first(fec_out.beat_first),
    .beat_last(fec_out.beat_last)
);
