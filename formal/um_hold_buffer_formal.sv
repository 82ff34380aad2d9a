// Proof top for the hold buffer, flat ports left free for the solver
module um_hold_buffer_formal
  import um_pkg::*;
#(
    parameter int unsigned SEQ_BITS = 4,
    parameter int unsigned HOLD_FLITS = 4,
    parameter int unsigned FLIT_BEATS = 2,
    parameter logic [BEAT_WIDTH-1:0] DATA_MASK = '1,
    parameter logic [RECORD_COUNT_WIDTH-1:0] COUNT_MASK = '1,
    parameter directory_t DIRECTORY_MASK = '1,
    parameter bit CHECK_CONTROL = 1'b1,
    parameter bit CHECK_DATA = 1'b1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                write_valid,
    input logic       [        BEAT_WIDTH-1:0] write_data,
    input logic                                write_first,
    input logic                                write_last,
    input logic       [          SEQ_BITS-1:0] write_seq,
    input logic       [RECORD_COUNT_WIDTH-1:0] write_record_count,
    input directory_t                          write_directory,
    input logic                                drop_beyond_gap,
    input logic                                session_restart,
    input logic                                release_ready,
    input logic       [          SEQ_BITS-1:0] track_choice
);

  um_hold_if hold ();
  um_release_if release_out ();
  um_link_status_if link ();
  logic [5:0] occupancy;

  assign hold.write_valid = write_valid;
  assign hold.write_data = write_data;
  assign hold.write_first = write_first;
  assign hold.write_last = write_last;
  assign hold.write_seq = SEQ_WIDTH'(write_seq);
  assign hold.write_record_count = write_record_count;
  assign hold.write_directory = write_directory;
  assign hold.drop_beyond_gap = drop_beyond_gap;
  assign hold.session_restart = session_restart;
  assign release_out.ready = release_ready;

  // The hold buffer reads none of the link state
  always_comb begin
    link.state = LINK_UP;
    link.tx_mode = TX_MODE_FLITS;
    link.tx_lanes = '0;
    link.rx_lanes = '0;
    link.tx_lane_enable = '0;
    link.local_param = '0;
    link.rx_enable = 1'b1;
    link.accept_messages = 1'b1;
    link.link_up = 1'b0;
    link.far_expected_seq = '0;
    link.retrain = 1'b0;
    link.session_end = 1'b0;
  end

  um_hold_buffer #(
      .SEQ_BITS  (SEQ_BITS),
      .HOLD_FLITS(HOLD_FLITS),
      .FLIT_BEATS(FLIT_BEATS)
  ) u_dut (
      .clk,
      .rst_n,
      .hold,
      .release_out,
      .link,
      .occupancy
  );

  um_hold_buffer_props #(
      .SEQ_BITS(SEQ_BITS),
      .HOLD_FLITS(HOLD_FLITS),
      .FLIT_BEATS(FLIT_BEATS),
      .DATA_MASK(DATA_MASK),
      .COUNT_MASK(COUNT_MASK),
      .DIRECTORY_MASK(DIRECTORY_MASK),
      .CHECK_CONTROL(CHECK_CONTROL),
      .CHECK_DATA(CHECK_DATA)
  ) u_props (
      .clk,
      .rst_n,
      .write_valid,
      .write_data,
      .write_first,
      .write_last,
      .write_seq,
      .write_record_count,
      .write_directory,
      .drop_beyond_gap,
      .session_restart,
      .release_seq(SEQ_BITS'(hold.release_seq)),
      .slot_valid(HOLD_FLITS'(hold.slot_valid)),
      .empty(hold.empty),
      .out_valid(release_out.valid),
      .out_ready(release_out.ready),
      .out_data(release_out.data),
      .out_first(release_out.first),
      .out_last(release_out.last),
      .out_record_count(release_out.record_count),
      .out_directory(release_out.directory),
      .occupancy,
      .release_active(u_dut.release_active),
      .bypass(u_dut.fetch_bypass),
      .ram_write(u_dut.u_store.write_enable),
      .ram_write_address(u_dut.u_store.write_address),
      .ram_read(u_dut.u_store.read_enable),
      .ram_read_address(u_dut.u_store.read_address),
      .track_choice
  );

`ifdef UM_FORMAL
  // No RAM upset
  // Every read lands with a zero syndrome, as it does from an upset-free store whose rows are
  // all written whole before they are read. The lost-beat path is left to simulation.
  a_read_clean :
  assume property (@(posedge clk)
      !rst_n || !u_dut.read_landing
      || (u_dut.u_store.read_corrected == '0 && u_dut.u_store.read_uncorrectable == '0));

  // Reachability of the three sources of a released beat 0's directory and of a tail slot that
  // reads the next flit's last beat
  cover_first_from_write :
  cover property (@(posedge clk)
      rst_n && u_dut.read_landing && u_dut.read_tag.from_write && u_dut.out_push);

  cover_first_from_tail :
  cover property (@(posedge clk)
      rst_n && u_dut.read_landing && u_dut.read_tag.first && !u_dut.read_tag.from_write
      && u_dut.out_push);

  cover_first_bypass :
  cover property (@(posedge clk) rst_n && u_dut.fetch_bypass && u_dut.fetch_beat == '0);

  cover_tail_and_next_head :
  cover property (@(posedge clk)
      rst_n && u_dut.read_landing && u_dut.read_tag.from_tail && u_dut.read_tag.load_tail
      && u_dut.out_push);

  // Bits the lemmas follow: the checked data bits, and the header and directory bits that a
  // release from the store takes its sideband from
  localparam int unsigned RECORD_COUNT_LOW = 12;
  localparam int unsigned DIRECTORY_TOP_OFFSET = DIRECTORY_TOP_BYTE % BEAT_BYTES;

  function automatic logic [BEAT_WIDTH-1:0] followed_bits();
    logic [BEAT_WIDTH-1:0] mask;
    mask = DATA_MASK;
    mask[RECORD_COUNT_LOW+:RECORD_COUNT_WIDTH] |= COUNT_MASK;
    for (int record = 0; record < MAX_RECORDS; record++) begin
      mask[8*(DIRECTORY_TOP_OFFSET-record)+:8] |= DIRECTORY_MASK[record];
    end
    return mask;
  endfunction

  localparam logic [BEAT_WIDTH-1:0] FOLLOWED = followed_bits();

  // Helper invariants for the k-induction proof of the released contents. They tie the
  // unit's release path, output queue and store to the ghost in the property module.
  if (CHECK_DATA) begin : g_lemmas
    localparam int unsigned OUT_DEPTH = 4;
    localparam int unsigned BEAT_BITS = (FLIT_BEATS > 1) ? $clog2(FLIT_BEATS) : 1;
    localparam logic [BEAT_BITS-1:0] LAST_BEAT = BEAT_BITS'(FLIT_BEATS - 1);
    localparam logic [SEQ_BITS-1:0] DEPTH = SEQ_BITS'(HOLD_FLITS);

    typedef logic [$clog2(HOLD_FLITS)-1:0] slot_t;


    logic [ SEQ_BITS-1:0] track_seq;
    logic                 track_held;
    logic                 track_open;
    logic [ SEQ_BITS-1:0] entry_seq    [OUT_DEPTH];
    logic [BEAT_BITS-1:0] entry_beat   [OUT_DEPTH];
    logic [ SEQ_BITS-1:0] landing_seq;
    logic [BEAT_BITS-1:0] landing_beat;
    logic [ SEQ_BITS-1:0] flight_seq;
    logic [BEAT_BITS-1:0] flight_beat;
    logic [ SEQ_BITS-1:0] after_seq;
    logic [BEAT_BITS-1:0] after_beat;
    logic [          1:0] entry_index  [OUT_DEPTH];
    logic [ SEQ_BITS-1:0] lasts_queued;

    assign track_seq  = u_props.track_seq;
    assign track_held = u_props.track_live && (track_seq - u_dut.release_seq) < DEPTH;
    assign track_open = u_props.write_open && u_props.write_open_seq == track_seq;

    // Number and beat of each queued beat, continuing from the ghost's output position
    always_comb begin
      logic [ SEQ_BITS-1:0] seq;
      logic [BEAT_BITS-1:0] beat;
      seq = u_props.out_seq;
      beat = u_props.out_beat;
      lasts_queued = '0;
      for (int k = 0; k < OUT_DEPTH; k++) begin
        entry_index[k] = 2'((32'(u_dut.out_read) + k) % OUT_DEPTH);
        entry_seq[k]   = seq;
        entry_beat[k]  = beat;
        if (k < 32'(u_dut.out_count)) begin
          if (beat == LAST_BEAT) begin
            seq = seq + 1'b1;
            beat = '0;
            lasts_queued = lasts_queued + 1'b1;
          end else begin
            beat = beat + 1'b1;
          end
        end
      end
      landing_seq  = seq;
      landing_beat = beat;
      if (u_dut.read_landing && u_dut.read_tag.push) begin
        if (beat == LAST_BEAT) begin
          seq  = seq + 1'b1;
          beat = '0;
        end else begin
          beat = beat + 1'b1;
        end
      end
      flight_seq  = seq;
      flight_beat = beat;
      if (u_dut.read_flight && u_dut.read_issued.push) begin
        if (beat == LAST_BEAT) begin
          seq  = seq + 1'b1;
          beat = '0;
        end else begin
          beat = beat + 1'b1;
        end
      end
      after_seq  = seq;
      after_beat = beat;
    end

    // Output queue pointers
    lemma_queue_pointers :
    assert property (@(posedge clk)
        !rst_n || (32'(u_dut.out_read) < OUT_DEPTH && 32'(u_dut.out_count) <= OUT_DEPTH
        && 32'(u_dut.out_write) == (32'(u_dut.out_read) + 32'(u_dut.out_count)) % OUT_DEPTH));

    lemma_queue_room :
    assert property (@(posedge clk)
        !rst_n || 32'(u_dut.out_count) + 32'(u_dut.read_flight) + 32'(u_dut.read_landing)
        <= OUT_DEPTH);

    // Writer agreement
    lemma_write_open :
    assert property (@(posedge clk)
        !rst_n || (u_props.write_open == u_dut.write_active
        && u_props.write_open == (u_props.write_beat != '0)
        && u_props.write_beat == u_dut.write_count
        && (!u_props.write_open || u_props.write_open_seq == u_dut.write_active_seq)));

    // Slots
    for (genvar slot = 0; slot < HOLD_FLITS; slot++) begin : g_slot
      lemma_valid_present :
      assert property (@(posedge clk) !rst_n || !u_dut.slot_valid[slot] || u_props.present[slot]);

      lemma_present_accounted :
      assert property (@(posedge clk)
          !rst_n || !u_props.present[slot] || u_dut.slot_valid[slot]
          || (u_props.write_open && slot_t'(u_props.write_open_seq) == slot)
          || (u_dut.release_active && slot_t'(u_dut.release_seq) == slot));
    end

    lemma_writing_present :
    assert property (@(posedge clk)
        !rst_n || !u_props.write_open
        || (u_props.present[slot_t'(u_props.write_open_seq)]
        && !u_dut.slot_valid[slot_t'(u_props.write_open_seq)]
        && (u_props.write_open_seq - u_dut.release_seq) < DEPTH));

    lemma_release_slot_clear :
    assert property (@(posedge clk)
        !rst_n || !u_dut.release_active || !u_dut.slot_valid[slot_t'(u_dut.release_seq)]);

    lemma_release_present :
    assert property (@(posedge clk)
        !rst_n || !u_dut.release_active || u_props.present[slot_t'(u_dut.release_seq)]);

    lemma_release_unstored_open :
    assert property (@(posedge clk)
        !rst_n || !u_dut.release_active || u_dut.release_stored
        || (u_props.write_open && u_props.write_open_seq == u_dut.release_seq
        && u_dut.release_beat <= u_props.write_beat));

    lemma_stored_complete :
    assert property (@(posedge clk)
        !rst_n || !(u_dut.release_active && u_dut.release_stored)
        || !(u_props.write_open && u_props.write_open_seq == u_dut.release_seq));

    // Output stream continues into the release
    lemma_stream_continues :
    assert property (@(posedge clk)
        !rst_n || (after_seq == u_dut.release_seq
        && after_beat == (u_dut.release_active ? u_dut.release_beat : '0)));

    // Tracked flit while held
    lemma_track_in_range :
    assert property (@(posedge clk)
        !rst_n || !u_props.track_live
        || 32'(SEQ_BITS'(track_seq - u_props.out_seq))
        < 32'(SEQ_BITS'(u_dut.release_seq - u_props.out_seq)) + HOLD_FLITS);

    lemma_track_present :
    assert property (@(posedge clk) !rst_n || !track_held || u_props.present[slot_t'(track_seq)]);

    lemma_present_tracked :
    assert property (@(posedge clk)
        !rst_n || !(u_props.present[slot_t'(track_seq)]
        && (track_seq - u_dut.release_seq) < DEPTH) || u_props.track_live);

    lemma_track_beats :
    assert property (@(posedge clk)
        !rst_n || !track_held
        || u_props.track_beats == (track_open ? (BEAT_BITS + 1)'(u_props.write_beat)
                                              : (BEAT_BITS + 1)'(FLIT_BEATS)));

    for (genvar beat = 0; beat < FLIT_BEATS; beat++) begin : g_store
      lemma_store_holds_track :
      assert property (@(posedge clk)
          !rst_n || !track_held || 32'(u_props.track_beats) <= beat
          || ((u_dut.u_store.u_data.memory[32'(slot_t'(track_seq)) * FLIT_BEATS + beat]
          ^ u_props.track_data[beat]) & FOLLOWED) == '0);
    end

    // The written bytes carry the sideband
    lemma_count_in_track :
    assert property (@(posedge clk)
        !rst_n || !u_props.track_live || u_props.track_beats == '0
        || ((u_props.track_data[0][RECORD_COUNT_LOW+:RECORD_COUNT_WIDTH]
        ^ u_props.track_record_count) & COUNT_MASK) == '0);

    directory_t track_tail_directory;

    always_comb begin
      for (int record = 0; record < MAX_RECORDS; record++) begin
        track_tail_directory[record] =
            u_props.track_data[LAST_BEAT][8*(DIRECTORY_TOP_OFFSET-record)+:8];
      end
    end

    lemma_directory_in_track :
    assert property (@(posedge clk)
        !rst_n || !u_props.track_live || !u_props.track_complete
        || ((track_tail_directory ^ u_props.track_directory) & DIRECTORY_MASK) == '0);

    // Queued and landing beats of the tracked flit
    for (genvar k = 0; k < OUT_DEPTH; k++) begin : g_queue
      lemma_queue_framing :
      assert property (@(posedge clk)
          !rst_n || k >= 32'(u_dut.out_count)
          || (u_dut.out_entry[entry_index[k]].first == (entry_beat[k] == '0)
          && u_dut.out_entry[entry_index[k]].last == (entry_beat[k] == LAST_BEAT)));

      lemma_queue_holds_track :
      assert property (@(posedge clk)
          !rst_n || k >= 32'(u_dut.out_count) || entry_seq[k] != track_seq
          || (u_props.track_live && 32'(entry_beat[k]) < 32'(u_props.track_beats)
          && ((u_dut.out_entry[entry_index[k]].data ^ u_props.track_data[entry_beat[k]])
          & FOLLOWED) == '0
          && (entry_beat[k] != '0
          || (((u_dut.out_sideband[32'(entry_index[k])/FLIT_BEATS].record_count
          ^ u_props.track_record_count) & COUNT_MASK) == '0
          && ((u_dut.out_sideband[32'(entry_index[k])/FLIT_BEATS].directory
          ^ u_props.track_directory) & DIRECTORY_MASK) == '0))));
    end

    // A slot that sends a beat carries its position. A head read sends none and loads the
    // last beat of the flit at the stream position into the tail.
    lemma_landing_framing :
    assert property (@(posedge clk)
        !rst_n || !u_dut.read_landing
        || (u_dut.read_tag.seq == landing_seq
        && (u_dut.read_tag.push ? (u_dut.read_tag.first == (landing_beat == '0)
        && u_dut.read_tag.last == (landing_beat == LAST_BEAT)
        && (!u_dut.read_tag.from_tail || u_dut.read_tag.last)
        && (!u_dut.read_tag.load_tail || u_dut.read_tag.from_tail)
        && (!u_dut.read_tag.from_write || (u_dut.read_tag.first && u_dut.read_tag.ram))
        && u_dut.read_tag.ram == (!u_dut.read_tag.from_tail || u_dut.read_tag.load_tail))
        : (landing_beat == '0 && !u_dut.read_tag.first && !u_dut.read_tag.last
        && !u_dut.read_tag.from_tail && !u_dut.read_tag.from_write && u_dut.read_tag.load_tail
        && u_dut.read_tag.ram))));

    lemma_flight_framing :
    assert property (@(posedge clk)
        !rst_n || !u_dut.read_flight
        || (u_dut.read_issued.seq == flight_seq
        && (u_dut.read_issued.push ? (u_dut.read_issued.first == (flight_beat == '0)
        && u_dut.read_issued.last == (flight_beat == LAST_BEAT)
        && (!u_dut.read_issued.from_tail || u_dut.read_issued.last)
        && (!u_dut.read_issued.load_tail || u_dut.read_issued.from_tail)
        && (!u_dut.read_issued.from_write || (u_dut.read_issued.first && u_dut.read_issued.ram))
        && u_dut.read_issued.ram == (!u_dut.read_issued.from_tail
        || u_dut.read_issued.load_tail))
        : (flight_beat == '0 && !u_dut.read_issued.first && !u_dut.read_issued.last
        && !u_dut.read_issued.from_tail && !u_dut.read_issued.from_write
        && u_dut.read_issued.load_tail && u_dut.read_issued.ram))));

    // A beat 0 read from the store belongs to a tailed release, so the tail holds its last
    // beat when it lands, or to the flit being written, whose directory is kept until then
    lemma_flight_first_tailed :
    assert property (@(posedge clk)
        !rst_n || !(u_dut.read_flight && u_dut.read_issued.first && !u_dut.read_issued.from_write)
        || (u_dut.release_tailed && u_dut.release_seq == u_dut.read_issued.seq));

    lemma_flight_first_writing :
    assert property (@(posedge clk)
        !rst_n || !(u_dut.read_flight && u_dut.read_issued.from_write)
        || (u_props.write_open && u_props.write_open_seq == u_dut.read_issued.seq));

    lemma_write_directory_holds_track :
    assert property (@(posedge clk)
        !rst_n || !(u_props.write_open && u_props.write_open_seq == track_seq)
        || (u_props.track_live
        && ((u_dut.write_directory ^ u_props.track_directory) & DIRECTORY_MASK) == '0));

    lemma_landing_first_writing :
    assert property (@(posedge clk)
        !rst_n || !(u_dut.read_landing && u_dut.read_tag.from_write)
        || u_dut.read_tag.seq != track_seq
        || (u_props.track_live
        && ((u_dut.write_directory ^ u_props.track_directory) & DIRECTORY_MASK) == '0));

    lemma_landing_first_tailed :
    assert property (@(posedge clk)
        !rst_n || !(u_dut.read_landing && u_dut.read_tag.first && !u_dut.read_tag.from_write)
        || (u_dut.release_tailed && u_dut.release_seq == u_dut.read_tag.seq
        && !(u_dut.read_flight && u_dut.read_issued.load_tail))
        || (u_dut.read_flight && u_dut.read_issued.from_tail
        && u_dut.read_issued.seq == u_dut.read_tag.seq));

    // The proof has no upsets, so the copies of the read tags agree. Without this lemma the
    // induction also searches states with copies apart, and it ran past the time limit.
    lemma_read_tag_copies :
    assert property (@(posedge clk)
        !rst_n || (u_dut.u_read_issued.copy0_q == u_dut.u_read_issued.copy1_q
        && u_dut.u_read_issued.copy0_q == u_dut.u_read_issued.copy2_q
        && u_dut.u_read_tag.copy0_q == u_dut.u_read_tag.copy1_q
        && u_dut.u_read_tag.copy0_q == u_dut.u_read_tag.copy2_q));

    lemma_not_lost :
    assert property (@(posedge clk) !rst_n || !u_dut.lost);

    // Beats read from the store, and beats sent from the tail
    lemma_flight_holds_track :
    assert property (@(posedge clk)
        !rst_n || !(u_dut.read_flight && u_dut.read_issued.push) || flight_seq != track_seq
        || (u_props.track_live && 32'(flight_beat) < 32'(u_props.track_beats)
        && (u_dut.read_issued.from_tail
        || ((u_dut.u_store.u_data.read_data ^ u_props.track_data[flight_beat]) & FOLLOWED)
        == '0)));

    lemma_landing_holds_track :
    assert property (@(posedge clk)
        !rst_n || !(u_dut.read_landing && u_dut.read_tag.push) || landing_seq != track_seq
        || (u_props.track_live && 32'(landing_beat) < 32'(u_props.track_beats)
        && (((u_dut.read_tag.from_tail ? u_dut.tail : u_dut.read_data)
        ^ u_props.track_data[landing_beat]) & FOLLOWED) == '0
        && (landing_beat != '0
        || (((u_dut.read_record_count ^ u_props.track_record_count) & COUNT_MASK) == '0
        && ((u_dut.read_directory ^ u_props.track_directory) & DIRECTORY_MASK) == '0))));

    // Tail loads. A load belongs to the flit at R, which is marked as tailed, and it reads that
    // flit's last beat.
    logic [SEQ_BITS-1:0] flight_load_seq;
    logic [SEQ_BITS-1:0] landing_load_seq;

    assign flight_load_seq  = u_dut.read_issued.seq + SEQ_BITS'(u_dut.read_issued.push);
    assign landing_load_seq = u_dut.read_tag.seq + SEQ_BITS'(u_dut.read_tag.push);

    lemma_flight_load_release :
    assert property (@(posedge clk)
        !rst_n || !(u_dut.read_flight && u_dut.read_issued.load_tail)
        || (u_dut.release_tailed && flight_load_seq == u_dut.release_seq
        && !(u_dut.release_active && u_dut.release_beat == LAST_BEAT)));

    lemma_landing_load_release :
    assert property (@(posedge clk)
        !rst_n || !(u_dut.read_landing && u_dut.read_tag.load_tail)
        || (u_dut.release_tailed && landing_load_seq == u_dut.release_seq));

    lemma_load_order :
    assert property (@(posedge clk)
        !rst_n || !(u_dut.read_landing && u_dut.read_tag.load_tail
        && u_dut.read_flight && u_dut.read_issued.load_tail));

    lemma_flight_load_holds_track :
    assert property (@(posedge clk)
        !rst_n || !(u_dut.read_flight && u_dut.read_issued.load_tail)
        || flight_load_seq != track_seq
        || (u_props.track_live && u_props.track_complete
        && ((u_dut.u_store.u_data.read_data ^ u_props.track_data[LAST_BEAT]) & FOLLOWED)
        == '0));

    lemma_landing_load_holds_track :
    assert property (@(posedge clk)
        !rst_n || !(u_dut.read_landing && u_dut.read_tag.load_tail)
        || landing_load_seq != track_seq
        || (u_props.track_live && u_props.track_complete
        && ((u_dut.read_data ^ u_props.track_data[LAST_BEAT]) & FOLLOWED) == '0));

    // A tailed release is stored whole, and once its load has landed the tail holds its last
    // beat until that beat has been sent
    lemma_tailed_stored :
    assert property (@(posedge clk)
        !rst_n || !u_dut.release_tailed
        || (u_dut.release_active ? u_dut.release_stored
                                 : u_dut.slot_valid[slot_t'(u_dut.release_seq)]));

    lemma_tail_holds_track :
    assert property (@(posedge clk)
        !rst_n || !u_dut.release_tailed || u_dut.release_seq != track_seq
        || (u_dut.read_flight && u_dut.read_issued.load_tail)
        || (u_dut.read_landing && u_dut.read_tag.load_tail)
        || (u_props.track_live && u_props.track_complete
        && ((u_dut.tail ^ u_props.track_data[LAST_BEAT]) & FOLLOWED) == '0));

    lemma_tail_sent_holds_track :
    assert property (@(posedge clk)
        !rst_n || !(u_dut.read_flight && u_dut.read_issued.from_tail)
        || u_dut.read_issued.seq != track_seq
        || (u_props.track_live && u_props.track_complete
        && ((u_dut.tail ^ u_props.track_data[LAST_BEAT]) & FOLLOWED) == '0));

    lemma_release_tracked_live :
    assert property (@(posedge clk)
        !rst_n || !(u_dut.release_active && u_dut.release_seq == track_seq)
        || u_props.track_live);
  end
`endif

endmodule
