// Receive FEC decoder
//
// Raw beats go straight on to the checker for the CRC while the syndromes of the three
// interleaved codewords are summed and the flit is written into one half of a double buffer.
// Three cycles after the raw last beat the result carries the single-byte correction of each
// codeword, the corrected-byte count per logical lane and the corrected header and directory,
// and from that cycle on the corrected beats of the flit are offered with valid/ready. The
// aligner's first and last marks frame each flit, and a flit whose beat count disagrees with
// them is reported uncorrectable.
module um_fec_decoder
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,
    um_rx_beat_if.sink beat_in,
    um_fec_rx_if.decoder fec_out,
    um_link_status_if.consumer link
);

  localparam int unsigned LAST_BEAT = BEATS_PER_FLIT - 1;
  localparam int unsigned HEADER_FIELD_BYTES = HEADER_BYTES + LINK_CTRL_BYTES;

  typedef logic [1:0] lane_slot_t;

  logic                                     write_half;
  logic       [  BEAT_INDEX_WIDTH-1:0]      write_beat;
  logic       [  BEAT_INDEX_WIDTH-1:0]      write_beat_next;
  logic                                     write_last;
  logic                                     start_misframed;
  logic                                     end_misframed;
  logic                                     flit_misframed;
  logic                                     partial_misframed;
  logic                                     located_misframed;

  logic                                     syndrome_valid;
  logic       [     FEC_CODEWORDS-1:0][7:0] syndrome_s0;
  logic       [     FEC_CODEWORDS-1:0][7:0] syndrome_s1;
  logic                                     partial_half;
  lane_map_t                                partial_lanes;
  logic                                     located_half;
  lane_map_t                                located_lanes;

  logic                                     located_valid;
  logic       [     FEC_CODEWORDS-1:0]      error_fixed;
  logic       [     FEC_CODEWORDS-1:0]      error_uncorrectable;
  logic       [     FEC_CODEWORDS-1:0][7:0] error_index;
  logic       [     FEC_CODEWORDS-1:0][7:0] error_position;
  logic       [     FEC_CODEWORDS-1:0][7:0] error_value;

  logic       [HEADER_FIELD_BYTES-1:0][7:0] raw_header;
  logic       [       MAX_RECORDS-1:0][7:0] raw_directory;
  logic       [HEADER_FIELD_BYTES-1:0][7:0] fixed_header;
  directory_t                               fixed_directory;
  logic       [         NUM_LANES-1:0][1:0] lane_corrected;

  // Raw tap
  assign fec_out.raw_valid = beat_in.valid;
  assign fec_out.raw_data = beat_in.data;
  assign fec_out.raw_first = beat_in.first;
  assign fec_out.raw_last = beat_in.last;

  // Write position
  //
  // The count restarts at every last beat rather than on the first one, to keep a mux off the
  // syndrome weight select. The count is voted. A count that still gets knocked out of step
  // spoils at most the flit it is in, which the framing check turns into an uncorrectable flit.
  assign write_last = write_beat == BEAT_INDEX_WIDTH'(LAST_BEAT);
  assign write_beat_next = beat_in.last ? '0 : write_beat + 1'b1;

  um_vote_reg #(
      .WIDTH(BEAT_INDEX_WIDTH)
  ) u_write_beat (
      .clk,
      .rst_n,
      .load(beat_in.valid),
      .d   (write_beat_next),
      .q   (write_beat)
  );

  // The half is voted, because a flipped half would write the next flit over the one being read
  um_vote_reg u_write_half (
      .clk,
      .rst_n,
      .load(beat_in.valid && beat_in.last),
      .d   (!write_half),
      .q   (write_half)
  );

  // Framing check
  assign start_misframed = beat_in.first && write_beat != '0;
  assign end_misframed   = beat_in.last && !write_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flit_misframed <= 1'b0;
    end else if (beat_in.valid) begin
      flit_misframed <= !beat_in.last && (start_misframed || (flit_misframed && !beat_in.first));
    end
  end

  // Syndromes
  um_rs_syndrome u_syndrome (
      .clk,
      .rst_n,
      .beat_valid(beat_in.valid),
      .beat_data (beat_in.data),
      .beat_last (beat_in.last),
      .beat_index(write_beat),
      .syndrome_valid,
      .syndrome_s0,
      .syndrome_s1
  );

  // Flit tag, in step with the syndrome and locator stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      located_valid <= 1'b0;
    end else begin
      located_valid <= syndrome_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_in.valid && beat_in.last) begin
      partial_lanes     <= link.rx_lanes;
      partial_misframed <= flit_misframed || start_misframed || end_misframed;
    end
    if (syndrome_valid) begin
      located_lanes     <= partial_lanes;
      located_misframed <= partial_misframed;
    end
  end

  // The half tags are voted, because a flipped tag would load a correction into the half of
  // another flit and mark that half ready under a good verdict.
  um_vote_reg u_partial_half (
      .clk,
      .rst_n,
      .load(beat_in.valid && beat_in.last),
      .d   (write_half),
      .q   (partial_half)
  );

  um_vote_reg u_located_half (
      .clk,
      .rst_n,
      .load(syndrome_valid),
      .d   (partial_half),
      .q   (located_half)
  );

  // Locators
  for (genvar codeword = 0; codeword < FEC_CODEWORDS; codeword++) begin : g_locator
    um_rs_locator #(
        .CODEWORD(codeword)
    ) u_locator (
        .clk,
        .syndrome_valid,
        .syndrome_s0        (syndrome_s0[codeword]),
        .syndrome_s1        (syndrome_s1[codeword]),
        .error_fixed        (error_fixed[codeword]),
        .error_uncorrectable(error_uncorrectable[codeword]),
        .error_index        (error_index[codeword]),
        .error_position     (error_position[codeword]),
        .error_value        (error_value[codeword])
    );
  end

  // Corrected header and directory
  //
  // A codeword that is not fixed has an error value of zero, so the index match needs no
  // further qualification.
  always_comb begin
    for (int unsigned index = 0; index < HEADER_FIELD_BYTES; index++) begin
      fixed_header[index] = raw_header[index];
      if (error_index[index%FEC_CODEWORDS] == 8'(index / FEC_CODEWORDS)) begin
        fixed_header[index] ^= error_value[index%FEC_CODEWORDS];
      end
    end
    for (int unsigned record = 0; record < MAX_RECORDS; record++) begin
      fixed_directory[record] = raw_directory[record];
      if (error_index[(DIRECTORY_TOP_BYTE-record)%FEC_CODEWORDS] ==
          8'((DIRECTORY_TOP_BYTE - record) / FEC_CODEWORDS)) begin
        fixed_directory[record] ^= error_value[(DIRECTORY_TOP_BYTE-record)%FEC_CODEWORDS];
      end
    end
  end

  // Corrected bytes per logical lane: flit byte k was on active slot k mod W
  always_comb begin
    lane_slot_t slot;
    lane_corrected = '0;
    for (int unsigned codeword = 0; codeword < FEC_CODEWORDS; codeword++) begin
      case (located_lanes.width)
        WIDTH_X4: slot = error_position[codeword][1:0];
        WIDTH_X2: slot = {1'b0, error_position[codeword][0]};
        default:  slot = 2'd0;
      endcase
      if (error_fixed[codeword]) begin
        lane_corrected[located_lanes.lane[slot]] += 2'd1;
      end
    end
  end

  // Result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fec_out.result_valid <= 1'b0;
    end else begin
      fec_out.result_valid <= located_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (located_valid) begin
      fec_out.result_fixed <= error_fixed;
      fec_out.result_position <= error_position;
      fec_out.result_value <= error_value;
      fec_out.result_uncorrectable <= |error_uncorrectable || located_misframed;
      fec_out.result_lane_corrected <= lane_corrected;
      fec_out.result_header <= fixed_header;
      fec_out.result_directory <= fixed_directory;
    end
  end

  // Double flit buffer
  um_fec_flit_buffer u_flit_buffer (
      .clk,
      .rst_n,
      .write_enable       (beat_in.valid),
      .write_half,
      .write_beat,
      .write_data         (beat_in.data),
      .peek_half          (located_half),
      .peek_header        (raw_header),
      .peek_directory     (raw_directory),
      .correction_load    (located_valid),
      .correction_half    (located_half),
      .correction_fixed   (error_fixed),
      .correction_position(error_position),
      .correction_value   (error_value),
      .read_valid         (fec_out.beat_valid),
      .read_ready         (fec_out.beat_ready),
      .read_data          (fec_out.beat_data),
      .read_first         (fec_out.beat_first),
      .read_last          (fec_out.beat_last)
  );

endmodule
