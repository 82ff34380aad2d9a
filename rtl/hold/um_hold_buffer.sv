// Hold buffer: good payload flits wait in the slot of their sequence number until every
// earlier one has arrived, and leave in order from R one beat per cycle. A flit that
// arrives as the next in order while the release path is idle passes its beats straight to
// the output as they are written. A flit released from the store has its last beat read
// first into the tail register, which gives the directory for beat 0 and is sent after beat 6,
// so no sideband is kept per slot. R advances only when the last beat of a release has been
// read, so a slot is never written while it is still being read. A beat read back from the
// store with an uncorrectable group stops the release until the session restarts, with R back
// at its flit and no slot held, which the receive checker reports as RECEIVE_STATE.
module um_hold_buffer
  import um_pkg::*;
#(
    parameter int unsigned SEQ_BITS   = SEQ_WIDTH,
    parameter int unsigned HOLD_FLITS = HOLD_DEPTH,
    parameter int unsigned FLIT_BEATS = BEATS_PER_FLIT
) (
    input logic clk,
    input logic rst_n,
    um_hold_if.hold hold,
    um_release_if.source release_out,
    um_link_status_if.consumer link,
    output logic [5:0] occupancy
);

  localparam int unsigned SLOT_BITS = $clog2(HOLD_FLITS);
  localparam int unsigned BEAT_BITS = (FLIT_BEATS > 1) ? $clog2(FLIT_BEATS) : 1;
  localparam int unsigned ROWS = HOLD_FLITS * FLIT_BEATS;
  localparam int unsigned ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned OUTPUT_DEPTH = 4;
  localparam int unsigned SIDEBANDS = (OUTPUT_DEPTH + FLIT_BEATS - 1) / FLIT_BEATS;
  localparam int unsigned SIDEBAND_SHIFT = $clog2(FLIT_BEATS);
  localparam int unsigned INDEX_BITS = 2;
  localparam int unsigned COUNT_BITS = 3;
  localparam int unsigned READ_STAGE = 1;
  localparam int unsigned GROUPS = BEAT_WIDTH / um_secded_pkg::SECDED_DATA_WIDTH;
  localparam logic [BEAT_BITS-1:0] LAST_BEAT = BEAT_BITS'(FLIT_BEATS - 1);
  localparam int unsigned RECORD_COUNT_LOW = 12;
  localparam int unsigned DIRECTORY_TOP_OFFSET = DIRECTORY_TOP_BYTE % BEAT_BYTES;

  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [BEAT_BITS-1:0] beat_t;
  typedef logic [ROW_BITS-1:0] row_t;

  typedef struct packed {
    logic [BEAT_WIDTH-1:0] data;
    logic                  first;
    logic                  last;
  } out_beat_t;

  typedef struct packed {
    logic [RECORD_COUNT_WIDTH-1:0] record_count;
    directory_t                    directory;
  } sideband_t;

  typedef struct packed {
    logic  active;
    beat_t count;
  } write_state_t;

  typedef struct packed {
    logic  active;
    logic  stored;
    logic  tailed;
    beat_t beat;
  } release_state_t;

  typedef struct packed {
    logic [COUNT_BITS-1:0] count;
    logic [INDEX_BITS-1:0] read;
    logic [INDEX_BITS-1:0] write;
  } out_queue_t;

  typedef struct packed {
    logic                first;
    logic                last;
    logic                push;
    logic                from_tail;
    logic                load_tail;
    logic                from_write;
    logic                ram;
    logic [SEQ_BITS-1:0] seq;
  } read_tag_t;

  // Slots
  logic           [        HOLD_FLITS-1:0] slot_valid;
  logic           [        HOLD_FLITS-1:0] slot_valid_q;
  logic           [        HOLD_FLITS-1:0] slot_next;

  // Write side
  logic           [          SEQ_BITS-1:0] write_seq;
  slot_t                                   write_slot;
  beat_t                                   write_beat;
  logic                                    write_active;
  directory_t                              write_directory;
  logic           [          SEQ_BITS-1:0] write_active_seq;
  beat_t                                   write_count;
  write_state_t                            write_state;
  write_state_t                            write_state_next;
  logic                                    writing_release;

  // Release side
  logic           [          SEQ_BITS-1:0] release_seq;
  slot_t                                   release_slot;
  logic                                    release_active;
  beat_t                                   release_beat;
  release_state_t                          release_state;
  release_state_t                          release_state_q;
  release_state_t                          release_next;
  logic                                    release_stored;
  logic                                    release_tailed;
  logic                                    release_start;
  logic                                    release_busy;
  beat_t                                   fetch_beat;
  logic                                    fetch_stored;
  logic                                    fetch_tailed;
  logic                                    fetch_partial;
  logic                                    fetch_in_ram;
  logic                                    fetch_room;
  logic                                    fetch_open;
  logic                                    fetch_head;
  logic                                    fetch_tail;
  logic                                    fetch_next_head;
  logic                                    fetch_read;
  logic                                    fetch_ram;
  logic                                    fetch_bypass;
  logic                                    fetch_step;
  logic                                    fetch_last;
  row_t                                    fetch_row;
  slot_t                                   next_slot;
  logic                                    read_flight;
  logic                                    read_landing;
  read_tag_t                               issued_next;
  read_tag_t                               read_issued;
  read_tag_t                               read_tag;
  logic           [RECORD_COUNT_WIDTH-1:0] read_record_count;
  directory_t                              read_directory;
  logic           [        BEAT_WIDTH-1:0] read_data;
  logic           [            GROUPS-1:0] read_uncorrectable;
  logic           [        BEAT_WIDTH-1:0] tail;
  directory_t                              tail_directory;

  // Lost beat
  logic                                    lose;
  logic                                    lost;
  logic                                    dropping;
  logic           [          SEQ_BITS-1:0] lose_seq;
  logic           [          SEQ_BITS-1:0] visible_release_seq;

  // Output queue
  out_beat_t                               out_entry            [OUTPUT_DEPTH];
  sideband_t                               out_sideband         [   SIDEBANDS];
  logic           [        COUNT_BITS-1:0] out_count;
  logic           [        INDEX_BITS-1:0] out_read;
  logic           [        INDEX_BITS-1:0] out_write;
  out_queue_t                              out_queue;
  out_queue_t                              out_queue_next;
  logic                                    out_push;
  logic                                    out_pop;
  out_beat_t                               out_incoming;
  sideband_t                               sideband_incoming;
  logic           [         SIDEBANDS-1:0] sideband_held;

  // Gap search
  logic           [        HOLD_FLITS-1:0] present;
  logic           [        HOLD_FLITS-1:0] present_from_release;
  logic           [           SLOT_BITS:0] gap_distance;
  logic           [        HOLD_FLITS-1:0] contiguous;

  logic           [                   5:0] held_count;

  function automatic row_t row_of(input slot_t slot, input beat_t beat);
    return row_t'(slot) * row_t'(FLIT_BEATS) + row_t'(beat);
  endfunction

  function automatic beat_t next_beat(input beat_t beat);
    return (beat == LAST_BEAT) ? '0 : beat + 1'b1;
  endfunction

  function automatic logic [INDEX_BITS-1:0] next_index(input logic [INDEX_BITS-1:0] index);
    return (index == INDEX_BITS'(OUTPUT_DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  // Two first beats in the queue are a whole flit apart, so at 8 beats per flit one sideband
  // register serves all four entries
  function automatic int unsigned sideband_of(input logic [INDEX_BITS-1:0] index);
    return 32'(index) >> SIDEBAND_SHIFT;
  endfunction

  // Write side
  assign write_seq = hold.write_seq[SEQ_BITS-1:0];
  assign write_slot = slot_t'(write_seq);
  assign write_beat = hold.write_first ? '0 : write_count;

  // The write state is voted, because a flipped count would store the rest of a flit in the
  // wrong rows
  assign write_state_next.active = !hold.write_last;
  assign write_state_next.count = next_beat(write_beat);

  um_vote_reg #(
      .WIDTH($bits(write_state_t))
  ) u_write_state (
      .clk,
      .rst_n,
      .load(hold.write_valid),
      .d   (write_state_next),
      .q   (write_state)
  );

  assign write_active = write_state.active;
  assign write_count  = write_state.count;

  // The number being written is voted too, because a flipped copy that equals R would start
  // a release of rows that were never written
  um_vote_reg #(
      .WIDTH(SEQ_BITS)
  ) u_write_active_seq (
      .clk,
      .rst_n,
      .load(hold.write_valid && hold.write_first),
      .d   (write_seq),
      .q   (write_active_seq)
  );

  // Directory of the flit being written
  always_ff @(posedge clk) begin
    if (hold.write_valid && hold.write_first) begin
      write_directory <= hold.write_directory;
    end
  end

  // Release start: a stored flit, or the next in order while it is being written
  assign release_slot = slot_t'(release_seq);
  assign release_start = !lost && !release_active && (slot_valid[release_slot] ||
      (write_active && write_active_seq == release_seq) ||
      (hold.write_valid && hold.write_first && write_seq == release_seq));
  assign release_busy = release_active || release_start;
  assign writing_release = hold.write_valid && write_seq == release_seq && release_busy;

  // Each beat of the release comes from the RAM once written, or straight from the write
  // port in the cycle it is written. A read lands two cycles after it is issued, because the
  // store registers the macros' words before the decode. A bypass waits while a read is on its way
  // so that the beats keep their order, and the queue keeps room for every read in flight.
  assign fetch_beat = release_active ? release_beat : '0;
  assign fetch_stored = release_active ? release_stored : slot_valid[release_slot];
  assign fetch_tailed = release_tailed;
  assign fetch_partial = write_active && write_active_seq == release_seq &&
      fetch_beat < write_count;
  assign fetch_in_ram = fetch_stored ||
      (fetch_partial && (fetch_beat != '0 || !(hold.write_valid && hold.write_last)));
  assign fetch_room = 32'(out_count) + 32'(read_flight) + 32'(read_landing) < OUTPUT_DEPTH;

  // The store's reads take fetch_open in place of release_busy. The two agree wherever a read
  // can be issued (a stored or partly written slot, or a beat past 0), and fetch_open keeps the
  // write port's number compare off the macros' read address and enable. For the same reason
  // the read enable does not look at the write port at all, so beat 0 of the flit being written
  // is also read in the cycle its last beat is written. That read gets no tag and never lands.
  assign fetch_open = release_active || !lost;

  // Beat 0 of a stored flit needs the directory of its last beat, so that beat is read first
  // (the head read) and waits in the tail register. The tail is sent in a fetch slot of its
  // own, and when the next slot is stored the same slot reads that flit's last beat, so a run
  // of stored flits still leaves at one beat per cycle. Beat 0 of the flit being written takes
  // the directory kept from its write port instead, unless its last beat is written in that
  // cycle, since the next flit could then replace the kept directory before the read lands.
  assign fetch_head = fetch_open && fetch_stored && !fetch_tailed && fetch_beat == '0 && fetch_room;
  assign fetch_tail = fetch_open && fetch_tailed && fetch_beat == LAST_BEAT && fetch_room;
  assign next_slot = release_slot + 1'b1;
  assign fetch_next_head = fetch_tail && slot_valid[next_slot];
  assign fetch_read = fetch_open && (fetch_stored || fetch_partial) && fetch_room && !fetch_head &&
      !fetch_tail && (fetch_beat != '0 || fetch_tailed || !fetch_stored);
  assign fetch_ram = fetch_read && fetch_in_ram;
  assign fetch_bypass = writing_release && !fetch_in_ram && write_beat == fetch_beat &&
      !read_flight && !read_landing && (32'(out_count) < OUTPUT_DEPTH);
  assign fetch_step = fetch_ram || fetch_tail || fetch_bypass;
  assign fetch_last = fetch_beat == LAST_BEAT;

  always_comb begin
    if (fetch_next_head) begin
      fetch_row = row_of(next_slot, LAST_BEAT);
    end else if (fetch_head) begin
      fetch_row = row_of(release_slot, LAST_BEAT);
    end else begin
      fetch_row = row_of(release_slot, fetch_beat);
    end
  end

  // R is left out of the vote, because the receive checker compares it with E every cycle. A
  // lost beat puts R back to its own flit, which may already have moved R on. That happens in
  // the cycle after the landing, and until then the hold port shows the number kept in
  // lose_seq. Inside, R is read only by logic that the stop holds idle in that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_seq <= '0;
    end else begin
      if (dropping && lost) begin
        release_seq <= lose_seq;
      end else if (fetch_step && fetch_last) begin
        release_seq <= release_seq + 1'b1;
      end
      if (hold.session_restart) begin
        release_seq <= '0;
      end
    end
  end

  // The rest of the release state is voted, because a flipped bit would send one release
  // misframed or from rows not yet written
  always_comb begin
    release_next.stored = fetch_stored || (writing_release && hold.write_last);
    release_next.tailed = fetch_tailed || fetch_head;
    if (!release_busy) begin
      release_next = '0;
    end else if (fetch_step && fetch_last) begin
      release_next.active = 1'b0;
      release_next.tailed = fetch_next_head;
      release_next.beat   = '0;
    end else begin
      release_next.active = 1'b1;
      release_next.beat   = fetch_step ? next_beat(fetch_beat) : fetch_beat;
    end
  end

  um_vote_reg #(
      .WIDTH($bits(release_state_t))
  ) u_release_state (
      .clk,
      .rst_n,
      .load(release_busy || dropping),
      .d   (release_next),
      .q   (release_state_q)
  );

  assign release_state  = dropping ? '0 : release_state_q;

  assign release_active = release_state.active;
  assign release_stored = release_state.stored;
  assign release_tailed = release_state.tailed;
  assign release_beat   = release_state.beat;

  // Slot valid bits
  // A lost beat drops every slot through dropping, which masks the bits in the cycle after the
  // landing, so that the uncorrectable flag does not reach the enables of all the slots.
  always_comb begin
    slot_next = slot_valid;
    if (hold.drop_beyond_gap) begin
      slot_next = slot_next & contiguous;
    end
    if (release_start) begin
      slot_next[release_slot] = 1'b0;
    end
    if (hold.write_valid && hold.write_last && !writing_release) begin
      slot_next[write_slot] = 1'b1;
    end
    if (lost) begin
      slot_next = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= slot_next;
    end
  end

  assign slot_valid = dropping ? '0 : slot_valid_q;

  // Flit store
  // The store registers the macros' words ahead of the decode, because their read access
  // takes most of the period at the slow corner. A corrected beat is used as it is and is not
  // counted.
  um_ram_2p_ecc #(
      .WORDS     (ROWS),
      .WIDTH     (BEAT_WIDTH),
      .READ_STAGE(READ_STAGE)
  ) u_store (
      .clk,
      .write_enable  (hold.write_valid),
      .write_address (row_of(write_slot, write_beat)),
      .write_data    (hold.write_data),
      .write_mask    ('1),
      .read_enable   (fetch_read || fetch_head || fetch_next_head),
      .read_address  (fetch_row),
      .read_data,
      /* verilator lint_off PINCONNECTEMPTY */
      .read_corrected(),
      /* verilator lint_on PINCONNECTEMPTY */
      .read_uncorrectable
  );

  // Reads in flight
  um_vote_reg u_read_flight (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (fetch_ram || fetch_head || fetch_tail),
      .q   (read_flight)
  );

  um_vote_reg u_read_landing (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (read_flight),
      .q   (read_landing)
  );

  // The tags are voted as well. A flipped mark would misframe a release, and a flipped number
  // would send R to the wrong flit after a lost beat.
  always_comb begin
    issued_next.first = fetch_beat == '0 && !fetch_head;
    issued_next.last = fetch_last && !fetch_head;
    issued_next.push = !fetch_head;
    issued_next.from_tail = fetch_tail;
    issued_next.load_tail = fetch_head || fetch_next_head;
    issued_next.from_write = fetch_ram && fetch_beat == '0 && !fetch_stored;
    issued_next.ram = fetch_ram || fetch_head || fetch_next_head;
    issued_next.seq = release_seq;
  end

  um_vote_reg #(
      .WIDTH($bits(read_tag_t))
  ) u_read_issued (
      .clk,
      .rst_n,
      .load(fetch_ram || fetch_head || fetch_tail),
      .d   (issued_next),
      .q   (read_issued)
  );

  um_vote_reg #(
      .WIDTH($bits(read_tag_t))
  ) u_read_tag (
      .clk,
      .rst_n,
      .load(read_flight),
      .d   (read_issued),
      .q   (read_tag)
  );

  // Lost beat
  // The flags are OR'd over the beat, because every row is written whole. Only a landing
  // read's flags count, since rows never written hold random check bits.
  assign lose = read_landing && read_tag.ram && !lost && (|read_uncorrectable);

  um_vote_reg u_lost (
      .clk,
      .rst_n,
      .load(lose || hold.session_restart),
      .d   (!hold.session_restart),
      .q   (lost)
  );

  // The registers of R, the release and the slots take the lost beat one cycle late. In that
  // cycle dropping masks the release and the slots as cleared, and the number of the landing
  // read waits in lose_seq.
  um_vote_reg u_dropping (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (lose),
      .q   (dropping)
  );

  um_vote_reg #(
      .WIDTH(SEQ_BITS)
  ) u_lose_seq (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (read_tag.seq),
      .q   (lose_seq)
  );

  assign visible_release_seq = (dropping && lost) ? lose_seq : release_seq;

  // Tail register
  // The tail is loaded by a landing head read and sent by the fetch slot that follows beat 6.
  // The next head read may land in that same slot, which sends the old tail as it loads.
  always_ff @(posedge clk) begin
    if (read_landing && read_tag.load_tail) begin
      tail <= read_data;
    end
  end

  // A beat 0 read from the store takes its record count from its own header and its directory
  // from the tail or, for the flit being written, from the write port
  always_comb begin
    for (int record = 0; record < MAX_RECORDS; record++) begin
      tail_directory[record] = tail[8*(DIRECTORY_TOP_OFFSET-record)+:8];
    end
  end

  assign read_record_count = read_data[RECORD_COUNT_LOW+:RECORD_COUNT_WIDTH];
  assign read_directory = read_tag.from_write ? write_directory : tail_directory;

  // Output queue
  always_comb begin
    if (read_landing) begin
      out_incoming = '{
          data: read_tag.from_tail ? tail : read_data,
          first: read_tag.first,
          last: read_tag.last
      };
      sideband_incoming = '{record_count: read_record_count, directory: read_directory};
    end else begin
      out_incoming = '{data: hold.write_data, first: fetch_beat == '0, last: fetch_last};
      sideband_incoming = '{
          record_count: hold.write_record_count,
          directory: hold.write_directory
      };
    end
  end

  assign out_push = (read_landing && read_tag.push && !lost && !lose) || fetch_bypass;
  assign out_pop  = release_out.valid && release_out.ready;

  // The count and pointers are voted, because after a flipped bit every later release would
  // leave misframed until rst_n.
  always_comb begin
    out_queue_next.count = out_count + COUNT_BITS'(out_push) - COUNT_BITS'(out_pop);
    out_queue_next.read  = out_read;
    out_queue_next.write = out_write;
    if (out_push) out_queue_next.write = next_index(out_write);
    if (out_pop) out_queue_next.read = next_index(out_read);
  end

  um_vote_reg #(
      .WIDTH($bits(out_queue_t))
  ) u_out_queue (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (out_queue_next),
      .q   (out_queue)
  );

  assign out_count = out_queue.count;
  assign out_read  = out_queue.read;
  assign out_write = out_queue.write;

  // The free entry at the write pointer, and a sideband that no queued first beat holds, are
  // loaded in every cycle whether or not a beat is pushed, and out_push only moves the pointer.
  // This keeps the write port's number compare off the enables of the wide entries. The data
  // seen at the release port may then change while valid is low. A head leaving in the cycle
  // frees its sideband, as it is read before the write.
  always_comb begin
    sideband_held = '0;
    for (int k = 0; k < OUTPUT_DEPTH; k++) begin
      if (k < 32'(out_count) && !(k == 0 && out_pop) &&
          out_entry[out_read+INDEX_BITS'(k)].first) begin
        sideband_held[sideband_of(out_read+INDEX_BITS'(k))] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (32'(out_count) < OUTPUT_DEPTH) begin
      out_entry[out_write] <= out_incoming;
    end
    if (out_incoming.first && !sideband_held[sideband_of(out_write)]) begin
      out_sideband[sideband_of(out_write)] <= sideband_incoming;
    end
  end

  assign release_out.valid = out_count != '0;
  assign release_out.data = out_entry[out_read].data;
  assign release_out.first = out_entry[out_read].first;
  assign release_out.last = out_entry[out_read].last;
  assign release_out.record_count = out_sideband[sideband_of(out_read)].record_count;
  assign release_out.directory = out_sideband[sideband_of(out_read)].directory;

  // Slots contiguous from R survive a drop
  always_comb begin
    present = slot_valid;
    if (release_active) present[release_slot] = 1'b1;
    present_from_release = HOLD_FLITS'({present, present} >> release_slot);
    gap_distance = (SLOT_BITS + 1)'(HOLD_FLITS);
    for (int offset = HOLD_FLITS - 1; offset >= 0; offset--) begin
      if (!present_from_release[offset]) gap_distance = (SLOT_BITS + 1)'(offset);
    end
    for (int unsigned slot = 0; slot < HOLD_FLITS; slot++) begin
      contiguous[slot] = {1'b0, slot_t'(slot) - release_slot} < gap_distance;
    end
  end

  // Status
  always_comb begin
    held_count = '0;
    for (int unsigned slot = 0; slot < HOLD_FLITS; slot++) begin
      held_count += 6'(slot_valid[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy  <= '0;
      hold.empty <= 1'b1;
    end else begin
      occupancy <= held_count + 6'(release_active) +
          6'(write_active && !(release_active && write_active_seq == release_seq));
      hold.empty <= !(|slot_valid) && !release_busy && !read_flight && !read_landing &&
          !out_push && out_count == '0 && !write_active && !hold.write_valid;
    end
  end

  always_comb begin
    hold.release_seq = '0;
    hold.release_seq[SEQ_BITS-1:0] = visible_release_seq;
    hold.slot_valid = '0;
    hold.slot_valid[HOLD_FLITS-1:0] = slot_valid;
    hold.release_active = release_active;
  end

endmodule
