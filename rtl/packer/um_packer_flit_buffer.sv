// Double flit buffer of the packer and its output to the sequencer.
// Each plan from the arbiter is executed a cycle later: the window of up to two
// skid beats is aligned to the fill position and written, and the records go to
// the directory of the flit being filled, which moves to its buffer when the
// flit closes. A closed flit is sent as eight beats, header count and directory
// included. The buffer being sent can already take new dwords in beats that
// have been taken, which the arbiter's write limit guarantees. Parity bits move
// with the dwords and records and go out with every beat, so the sequencer can
// check the image it feeds to the CRC. The plan carries parity of its own, and a
// plan that fails it, or a failed framing check at an ingress, spoils the parity
// of every later beat.
module um_packer_flit_buffer
  import um_pkg::*;
  import um_packer_pkg::*;
(
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       flush,
    input  plan_t                                                      plan,
    input  logic                                                       ingress_fault,
    input  logic  [       NUM_CLASSES-1:0][1:0][       BEAT_WIDTH-1:0] entry_data,
    input  logic  [       NUM_CLASSES-1:0][1:0][BEAT_PARITY_WIDTH-1:0] entry_parity,
    // State to the arbiter
    output logic  [                   1:0]                             buffer_full,
    output logic                                                       present_buffer,
    output logic  [  BEAT_INDEX_WIDTH-1:0]                             present_beat,
    // Messages ended in a flit that the sequencer has taken
    output logic                                                       flit_taken,
    output logic  [RECORD_COUNT_WIDTH-1:0]                             taken_message_ends,
    // Flit output
    output logic                                                       out_valid,
    input  logic                                                       out_ready,
    output logic  [        BEAT_WIDTH-1:0]                             out_data,
    output logic  [ BEAT_PARITY_WIDTH-1:0]                             out_parity,
    output logic                                                       out_last
);

  localparam int unsigned SPAN_DWORDS = 64;
  localparam int unsigned SPAN_WIDTH = SPAN_DWORDS * DWORD_WIDTH;
  localparam int unsigned WINDOW_WIDTH = WINDOW_DWORDS * DWORD_WIDTH;
  localparam int unsigned DWORD_GROUPS = DWORD_WIDTH / PARITY_GROUP_WIDTH;
  localparam int unsigned WINDOW_GROUPS = WINDOW_DWORDS * DWORD_GROUPS;
  localparam int unsigned SPAN_GROUPS = SPAN_DWORDS * DWORD_GROUPS;
  localparam int unsigned FLIT_GROUPS = FLIT_BYTES * 8 / PARITY_GROUP_WIDTH;
  localparam int unsigned GROUP_BYTES = PARITY_GROUP_WIDTH / 8;
  localparam int unsigned PAYLOAD_GROUP = PAYLOAD_BYTE / GROUP_BYTES;
  localparam int unsigned PLAN_PARITY_WIDTH = 6 + RECORDS_PER_CYCLE;
  localparam int unsigned OUT_SLICES = 4;
  localparam int unsigned SLICE_BYTES = BEAT_BYTES / OUT_SLICES;
  localparam int unsigned SLICE_GROUPS = BEAT_PARITY_WIDTH / OUT_SLICES;

  // Parity of the plan fields that the buffer reads. The valid bit and the selects are left
  // out, as they are not read from plan_q. The fields that the arbiter settles last (the dword
  // count, the record count and the close) get groups of their own, so that their parity trees
  // stay short on the arbiter's longest paths.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PLAN_PARITY_WIDTH-1:0] plan_parity(input plan_t p);
    logic [PLAN_PARITY_WIDTH-1:0] parity;
    parity[0] = ^{p.buffer, p.first_offset, p.first_dwords, p.write_start};
    parity[1] = ^p.write_dwords;
    parity[2] = ^{p.record_base, p.patch_index, p.patch_class};
    parity[3] = ^{p.record_count, p.patch, p.message_end};
    parity[4] = ^{p.close, p.close_data_end};
    parity[5] = ^p.close_records;
    for (int unsigned i = 0; i < RECORDS_PER_CYCLE; i++) begin
      parity[6+i] = ^p.records[i];
    end
    return parity;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Executed plan and its beats. The class and entry selects are used when the
  // beats are captured and the valid bit is voted in plan_valid, so their copies in
  // plan_q are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  plan_t plan_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic plan_valid;
  logic [PLAN_PARITY_WIDTH-1:0] plan_parity_q;
  logic plan_fault;
  logic spoil_q;
  logic [BEAT_WIDTH-1:0] first_data_q;
  logic [BEAT_WIDTH-1:0] second_data_q;
  logic [BEAT_PARITY_WIDTH-1:0] first_parity_q;
  logic [BEAT_PARITY_WIDTH-1:0] second_parity_q;
  logic [BEAT_WIDTH-1:0] second_source_data;
  logic [BEAT_PARITY_WIDTH-1:0] second_source_parity;

  // Storage
  logic [1:0][PAYLOAD_DWORDS-1:0][DWORD_WIDTH-1:0] data_q;
  logic [1:0][PAYLOAD_DWORDS-1:0][DWORD_GROUPS-1:0] data_parity_q;
  logic [MAX_RECORDS-1:0] fill_record_parity_q;
  logic [1:0][MAX_RECORDS-1:0] record_parity_q;
  logic [1:0] layout_parity_q;
  directory_t fill_directory_q;
  logic [RECORD_COUNT_WIDTH-1:0] fill_ends_q;
  directory_t [1:0] directory_q;
  logic [1:0][RECORD_COUNT_WIDTH-1:0] records_q;
  logic [1:0][POSITION_WIDTH-1:0] data_end_q;
  logic [1:0][RECORD_COUNT_WIDTH-1:0] ends_q;
  logic [1:0] complete_q;
  logic [1:0] complete_next;
  logic out_buffer_q;
  logic out_buffer_next;
  logic [BEAT_INDEX_WIDTH-1:0] out_beat_q;
  logic [BEAT_INDEX_WIDTH-1:0] out_beat_next;
  logic out_buffer_d;
  logic [BEAT_INDEX_WIDTH-1:0] out_beat_d;
  logic [OUT_SLICES-1:0] slice_buffer;
  logic [OUT_SLICES-1:0][BEAT_INDEX_WIDTH-1:0] slice_beat;

  logic [BEAT_WIDTH-1:0] first_aligned;
  logic [WINDOW_WIDTH-1:0] window;
  logic [SPAN_WIDTH-1:0] span;
  logic [SPAN_DWORDS-1:0] span_enable;
  logic [BEAT_PARITY_WIDTH-1:0] first_parity_aligned;
  logic [WINDOW_GROUPS-1:0] window_parity;
  logic [SPAN_GROUPS-1:0] span_parity;
  directory_t directory_next;
  logic [MAX_RECORDS-1:0] record_parity_next;
  logic [RECORD_COUNT_WIDTH-1:0] ends_next;
  logic [1:0][FLIT_BYTES-1:0][7:0] image;
  logic [1:0][FLIT_GROUPS-1:0] image_parity;
  logic [BEAT_PARITY_WIDTH-1:0] sent_parity;
  logic out_complete;
  logic take;

  // Capture
  um_vote_reg #(
      .WIDTH(1)
  ) u_plan_valid (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (plan.valid & ~flush),
      .q   (plan_valid)
  );

  // Second piece
  // Its own class's next beat is selected by the first class, as the first piece is, and
  // another class's head by the second class.
  assign second_source_data = plan.second_entry ? entry_data[plan.first_class][1]
      : entry_data[plan.second_class][0];
  assign second_source_parity = plan.second_entry ? entry_parity[plan.first_class][1]
      : entry_parity[plan.second_class][0];

  // The fields are read only while plan_valid is set, so they are taken in every cycle and
  // plan.valid does not fan out to them
  always_ff @(posedge clk) begin
    plan_q.valid          <= plan.valid;
    plan_q.buffer         <= plan.buffer;
    plan_q.first_class    <= plan.first_class;
    plan_q.second_class   <= plan.second_class;
    plan_q.second_entry   <= plan.second_entry;
    plan_q.first_offset   <= plan.first_offset;
    plan_q.first_dwords   <= plan.first_dwords;
    plan_q.write_start    <= plan.write_start;
    plan_q.write_dwords   <= plan.write_dwords;
    plan_q.record_base    <= plan.record_base;
    plan_q.record_count   <= plan.record_count;
    plan_q.records        <= plan.records;
    plan_q.patch          <= plan.patch;
    plan_q.patch_index    <= plan.patch_index;
    plan_q.patch_class    <= plan.patch_class;
    plan_q.message_end    <= plan.message_end;
    plan_q.close          <= plan.close;
    plan_q.close_records  <= plan.close_records;
    plan_q.close_data_end <= plan.close_data_end;
    first_data_q          <= entry_data[plan.first_class][0];
    second_data_q         <= second_source_data;
    first_parity_q        <= entry_parity[plan.first_class][0];
    second_parity_q       <= second_source_parity;
    plan_parity_q         <= plan_parity(plan);
  end

  // Plan check
  // A plan that fails its parity has already placed dwords or records with good parity, maybe
  // in the buffer being sent. We flip group 0 of every beat from then on until the flush, so
  // the sequencer fails each flit that can hold them and raises TRANSMIT_STATE. An ingress
  // fault sets the flag by the edge that captures the first plan made from its beat, and it
  // wins over the flush, because a port register checked in that cycle can misframe the next
  // session.
  assign plan_fault = plan_valid & (plan_parity(plan_q) != plan_parity_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spoil_q <= 1'b0;
    end else if (ingress_fault) begin
      spoil_q <= 1'b1;
    end else if (flush) begin
      spoil_q <= 1'b0;
    end else if (plan_fault) begin
      spoil_q <= 1'b1;
    end
  end

  // Window alignment: the rest of the first beat, then the second beat
  always_comb begin
    first_aligned = first_data_q >> (DWORD_WIDTH * plan_q.first_offset);
    for (int unsigned d = 0; d < BEAT_DWORDS; d++) begin
      if (d >= plan_q.first_dwords) begin
        first_aligned[d*DWORD_WIDTH+:DWORD_WIDTH] = '0;
      end
    end
    window = WINDOW_WIDTH'(first_aligned)
        | (WINDOW_WIDTH'(second_data_q) << (DWORD_WIDTH * plan_q.first_dwords));
    span = SPAN_WIDTH'(window) << (DWORD_WIDTH * plan_q.write_start);
    span_enable = ((SPAN_DWORDS'(1) << plan_q.write_dwords) - 1'b1) << plan_q.write_start;
  end

  // The same alignment for the parity bits, two per dword
  always_comb begin
    first_parity_aligned = first_parity_q >> (DWORD_GROUPS * plan_q.first_offset);
    for (int unsigned d = 0; d < BEAT_DWORDS; d++) begin
      if (d >= plan_q.first_dwords) begin
        first_parity_aligned[d*DWORD_GROUPS+:DWORD_GROUPS] = '0;
      end
    end
    window_parity = WINDOW_GROUPS'(first_parity_aligned)
        | (WINDOW_GROUPS'(second_parity_q) << (DWORD_GROUPS * plan_q.first_dwords));
    span_parity = SPAN_GROUPS'(window_parity) << (DWORD_GROUPS * plan_q.write_start);
  end

  always_ff @(posedge clk) begin
    if (plan_valid) begin
      for (int unsigned d = 0; d < PAYLOAD_DWORDS; d++) begin
        if (span_enable[d]) begin
          data_q[plan_q.buffer][d]        <= span[d*DWORD_WIDTH+:DWORD_WIDTH];
          data_parity_q[plan_q.buffer][d] <= span_parity[d*DWORD_GROUPS+:DWORD_GROUPS];
        end
      end
    end
  end

  // Directory of the flit being filled. A patched record's parity is updated by the change of
  // its class, not taken again from the stored record, so an upset before the patch still shows.
  always_comb begin
    directory_next = fill_directory_q;
    record_parity_next = fill_record_parity_q;
    if (plan_q.patch) begin
      directory_next[plan_q.patch_index].msg_class = plan_q.patch_class;
      record_parity_next[plan_q.patch_index] = fill_record_parity_q[plan_q.patch_index]
          ^ (^fill_directory_q[plan_q.patch_index].msg_class) ^ (^plan_q.patch_class);
    end
    for (int unsigned r = 0; r < MAX_RECORDS; r++) begin
      for (int unsigned i = 0; i < RECORDS_PER_CYCLE; i++) begin
        if (i < plan_q.record_count && 32'(plan_q.record_base) + i == r) begin
          directory_next[r] = plan_q.records[i];
          record_parity_next[r] = ^plan_q.records[i];
        end
      end
    end
    ends_next = fill_ends_q + RECORD_COUNT_WIDTH'(plan_q.message_end);
  end

  // Output
  // Once spoiled, beats are offered whether or not a flit is complete, because the sequencer
  // raises TRANSMIT_STATE only on a beat that it takes, and a faulty plan can leave a flit
  // unfinished. Only a complete flit takes its message ends off the count of messages held.
  assign out_complete       = complete_q[out_buffer_q];
  assign take               = out_valid & out_ready;
  assign out_valid          = out_complete | spoil_q;
  assign out_last           = out_beat_q == BEAT_INDEX_WIDTH'(BEATS_PER_FLIT - 1);
  assign buffer_full        = complete_q;
  assign present_buffer     = out_buffer_q;
  assign present_beat       = out_beat_q;
  assign flit_taken         = out_ready & out_complete & out_last;
  assign taken_message_ends = ends_q[out_buffer_q];

  // Send state
  // A flipped beat index or buffer select sends good beats in the wrong order or from the
  // wrong flit, and their parity still matches, so these are voted.
  always_comb begin
    complete_next   = complete_q;
    out_buffer_next = out_buffer_q;
    out_beat_next   = out_beat_q;
    if (take) begin
      out_beat_next = out_beat_q + 1'b1;
      if (out_last) begin
        complete_next[out_buffer_q] = 1'b0;
        out_buffer_next             = ~out_buffer_q;
      end
    end
    if (plan_valid && plan_q.close) begin
      complete_next[plan_q.buffer] = 1'b1;
    end
  end

  um_vote_reg #(
      .WIDTH(2)
  ) u_complete (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (flush ? 2'b00 : complete_next),
      .q   (complete_q)
  );

  assign out_buffer_d = out_buffer_next & ~flush;
  assign out_beat_d   = flush ? '0 : out_beat_next;

  um_vote_reg #(
      .WIDTH(1)
  ) u_out_buffer (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (out_buffer_d),
      .q   (out_buffer_q)
  );

  um_vote_reg #(
      .WIDTH(BEAT_INDEX_WIDTH)
  ) u_out_beat (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (out_beat_d),
      .q   (out_beat_q)
  );

  // Output selects per slice
  // Every quarter of the beat output takes its buffer and beat from voted copies of its own,
  // so that no vote drives the whole output mux. They load the same values as the send state.
  for (genvar s = 0; s < OUT_SLICES; s++) begin : g_slice
    um_vote_reg #(
        .WIDTH(1)
    ) u_buffer (
        .clk,
        .rst_n,
        .load(1'b1),
        .d   (out_buffer_d),
        .q   (slice_buffer[s])
    );

    um_vote_reg #(
        .WIDTH(BEAT_INDEX_WIDTH)
    ) u_beat (
        .clk,
        .rst_n,
        .load(1'b1),
        .d   (out_beat_d),
        .q   (slice_beat[s])
    );
  end

  // Message ends stay single because they only feed the count of messages dropped at a session
  // end, never the flit
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fill_directory_q     <= '0;
      fill_record_parity_q <= '0;
      fill_ends_q          <= '0;
      directory_q          <= '0;
      record_parity_q      <= '0;
      records_q            <= '0;
      data_end_q           <= '0;
      layout_parity_q      <= '0;
      ends_q               <= '0;
    end else begin
      if (plan_valid) begin
        if (plan_q.close) begin
          directory_q[plan_q.buffer]     <= directory_next;
          record_parity_q[plan_q.buffer] <= record_parity_next;
          records_q[plan_q.buffer]       <= plan_q.close_records;
          data_end_q[plan_q.buffer]      <= plan_q.close_data_end;
          layout_parity_q[plan_q.buffer] <= ^{plan_q.close_records, plan_q.close_data_end};
          ends_q[plan_q.buffer]          <= ends_next;
          fill_directory_q               <= '0;
          fill_record_parity_q           <= '0;
          fill_ends_q                    <= '0;
        end else begin
          fill_directory_q     <= directory_next;
          fill_record_parity_q <= record_parity_next;
          fill_ends_q          <= ends_next;
        end
      end
    end
  end

  // Flit images of both buffers. Each is built from its own registers only, and the output
  // selects the beat before the buffer, so the buffer select drives one mux per output bit.
  always_comb begin
    image = '0;
    for (int unsigned b = 0; b < 2; b++) begin
      image[b][1] = {records_q[b], 4'b0000};
      for (int unsigned d = 0; d < PAYLOAD_DWORDS; d++) begin
        if (d < data_end_q[b]) begin
          for (int unsigned k = 0; k < 4; k++) begin
            image[b][PAYLOAD_BYTE+4*d+k] = data_q[b][d][8*k+:8];
          end
        end
      end
      for (int unsigned r = 0; r < MAX_RECORDS; r++) begin
        image[b][DIRECTORY_TOP_BYTE-r] = image[b][DIRECTORY_TOP_BYTE-r] | directory_q[b][r];
      end
    end
  end

  // Parity of the images. The data end is not in the image, so its parity is taken out of the
  // header group's bit, and an upset of the data end or the record count shows there.
  always_comb begin
    image_parity = '0;
    for (int unsigned b = 0; b < 2; b++) begin
      image_parity[b][0] = layout_parity_q[b] ^ (^data_end_q[b]);
      for (int unsigned d = 0; d < PAYLOAD_DWORDS; d++) begin
        if (d < data_end_q[b]) begin
          image_parity[b][PAYLOAD_GROUP+DWORD_GROUPS*d+:DWORD_GROUPS] = data_parity_q[b][d];
        end
      end
      for (int unsigned r = 0; r < MAX_RECORDS; r++) begin
        image_parity[b][(DIRECTORY_TOP_BYTE-r)/GROUP_BYTES] =
            image_parity[b][(DIRECTORY_TOP_BYTE-r)/GROUP_BYTES] ^ record_parity_q[b][r];
      end
    end
  end

  for (genvar s = 0; s < OUT_SLICES; s++) begin : g_out
    logic [1:0][SLICE_BYTES*8-1:0] slice_data;
    logic [1:0][ SLICE_GROUPS-1:0] slice_parity;

    for (genvar b = 0; b < 2; b++) begin : g_buffer
      assign slice_data[b] = image[b][slice_beat[s]*BEAT_BYTES+s*SLICE_BYTES+:SLICE_BYTES];
      assign slice_parity[b] =
          image_parity[b][slice_beat[s]*BEAT_PARITY_WIDTH+s*SLICE_GROUPS+:SLICE_GROUPS];
    end

    assign out_data[s*SLICE_BYTES*8+:SLICE_BYTES*8]  = slice_data[slice_buffer[s]];
    assign sent_parity[s*SLICE_GROUPS+:SLICE_GROUPS] = slice_parity[slice_buffer[s]];
  end

  assign out_parity = sent_parity ^ BEAT_PARITY_WIDTH'(spoil_q);

endmodule
