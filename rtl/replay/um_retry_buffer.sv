// Retry store of the transmitter: one single-port RAM with SECDED check bits, shared by new-flit
// writes and replay reads. Beats are paired into 512-bit words and queued in a two-word write
// buffer; a read lands two cycles after it is issued, corrected, in a ring ahead of the stream.
// While a replay is offered its first words are prefetched into the same ring, and the offer is
// shown to the sequencer only once its first word is on the way, so a started replay has beat 0
// in the next cycle. Writes win the port unless the stream would otherwise run dry, and a read
// never passes a queued write of the same word. The last word of a flit waits apart until the
// sequencer's CRC of the flit arrives and is placed into its CRC field, and it is written whole
// before the next flit's last word.
module um_retry_buffer
  import um_pkg::*;
#(
    parameter int unsigned SEQ_BITS = SEQ_WIDTH,
    parameter int unsigned RETRY_FLITS = RETRY_DEPTH,
    parameter int unsigned FLIT_BEATS = BEATS_PER_FLIT
) (
    input logic clk,
    input logic rst_n,

    // New payload flits, slot taken from next_seq at the first beat
    input logic                  write_valid,
    input logic                  write_first,
    input logic [BEAT_WIDTH-1:0] write_data,
    input logic [  SEQ_BITS-1:0] next_seq,

    // CRC of the flit written last, before the next flit's last beat
    input logic        write_crc_valid,
    input logic [63:0] write_crc,

    // Offer and stream
    input  logic                  replay_pending,
    input  logic [  SEQ_BITS-1:0] replay_seq,
    input  logic                  replay_start,
    output logic                  replay_beat_valid,
    input  logic                  replay_beat_ready,
    output logic [BEAT_WIDTH-1:0] replay_beat_data,
    output logic                  replay_beat_last,

    // The offered flit's first word is read, so the offer may be started
    output logic offer_primed,

    // Slot of next_seq still has words to be read by the stream
    output logic slot_busy
);

  localparam int unsigned SLOT_BITS = (RETRY_FLITS > 1) ? $clog2(RETRY_FLITS) : 1;
  localparam int unsigned SLOT_WORDS = FLIT_BEATS / 2;
  localparam int unsigned WORD_BITS = (SLOT_WORDS > 1) ? $clog2(SLOT_WORDS) : 1;
  localparam int unsigned WORD_COUNT_BITS = $clog2(SLOT_WORDS + 1);
  localparam int unsigned WORD_SHIFT = (SLOT_WORDS > 1) ? WORD_BITS : 0;
  localparam int unsigned RAM_WORDS = RETRY_FLITS * SLOT_WORDS;
  localparam int unsigned ADDRESS_BITS = (RAM_WORDS > 1) ? $clog2(RAM_WORDS) : 1;
  localparam int unsigned BEAT_BITS = $clog2(FLIT_BEATS);
  localparam int unsigned WORD_WIDTH = 2 * BEAT_WIDTH;
  localparam int unsigned CRC_WIDTH = 64;
  localparam int unsigned CRC_LOW = BEAT_WIDTH + (CRC_BYTE % BEAT_BYTES) * 8;
  localparam int unsigned AGE_BITS = 3;

  // Flits long enough that a waiting last word has aged into tail_ready by the next last beat
  localparam bit TAIL_AGED = FLIT_BEATS >= (1 << AGE_BITS);

  // Ring of words read ahead of the stream, and words prefetched for an offer
  localparam int unsigned RING_WORDS = 4;
  localparam int unsigned RING_BITS = 2;
  localparam int unsigned PREFETCH_WORDS = (SLOT_WORDS > 1) ? 2 : 1;
  localparam int unsigned WRITE_DEPTH = 2;

  // The decode does not fit behind the macro in front of the sequencer's CRC pipeline, so the
  // wrapper registers it and a read lands two cycles after it is issued. The stream therefore
  // claims the port while two words or fewer are ahead of it.
  localparam int unsigned READ_STAGE = 1;
  localparam int unsigned URGENT_WORDS = 2;

  localparam logic [BEAT_BITS-1:0] LAST_BEAT = BEAT_BITS'(FLIT_BEATS - 1);
  localparam logic [WORD_COUNT_BITS-1:0] ALL_WORDS = WORD_COUNT_BITS'(SLOT_WORDS);
  localparam logic [WORD_COUNT_BITS-1:0] ALL_PREFETCH = WORD_COUNT_BITS'(PREFETCH_WORDS);
  localparam logic [RING_BITS:0] RING_FULL = (RING_BITS + 1)'(RING_WORDS);

  function automatic logic [RING_BITS-1:0] ring_add(input logic [RING_BITS-1:0] index,
                                                    input logic [RING_BITS-1:0] amount);
    logic [RING_BITS:0] sum;
    sum = index + amount;
    if (sum >= (RING_BITS + 1)'(RING_WORDS)) begin
      sum = sum - (RING_BITS + 1)'(RING_WORDS);
    end
    return sum[RING_BITS-1:0];
  endfunction

  function automatic logic [RING_BITS-1:0] ring_sub(input logic [RING_BITS-1:0] index,
                                                    input logic [RING_BITS-1:0] amount);
    logic [RING_BITS:0] difference;
    difference = {1'b0, index} + (RING_BITS + 1)'(RING_WORDS) - {1'b0, amount};
    if (difference >= (RING_BITS + 1)'(RING_WORDS)) begin
      difference = difference - (RING_BITS + 1)'(RING_WORDS);
    end
    return difference[RING_BITS-1:0];
  endfunction

  // Only the slot bits of the number address the RAM, and a word count never reaches a whole
  // slot where it is used as an address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ADDRESS_BITS-1:0] word_address(input logic [SEQ_BITS-1:0] seq,
                                                           input logic [WORD_COUNT_BITS-1:0] word);
    logic [SLOT_BITS-1:0] slot;
    slot = SLOT_BITS'(seq);
    return (ADDRESS_BITS'(slot) << WORD_SHIFT) | ADDRESS_BITS'(word);
  endfunction

  // Word index of a beat: the beat number without its lowest bit
  function automatic logic [WORD_COUNT_BITS-1:0] word_of_beat(input logic [BEAT_BITS-1:0] beat);
    logic [WORD_COUNT_BITS-1:0] word;
    word = '0;
    for (int bit_index = 1; bit_index < BEAT_BITS; bit_index++) begin
      word[bit_index-1] = beat[bit_index];
    end
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // RAM port
  logic                       ram_enable;
  logic                       ram_write_enable;
  logic [   ADDRESS_BITS-1:0] ram_address;
  logic [     WORD_WIDTH-1:0] ram_write_data;
  logic [     WORD_WIDTH-1:0] ram_read_data;

  // Write side
  logic [       SEQ_BITS-1:0] write_seq;
  logic [      BEAT_BITS-1:0] write_beat;
  logic [      BEAT_BITS-1:0] write_index;
  logic [     BEAT_WIDTH-1:0] even_beat;
  logic                       write_push;
  logic [   ADDRESS_BITS-1:0] push_address;
  logic [     WORD_WIDTH-1:0] write_buffer_data    [WRITE_DEPTH];
  logic [   ADDRESS_BITS-1:0] write_buffer_address [WRITE_DEPTH];
  logic [                1:0] write_count;
  logic                       write_pop;

  // Last word, waiting for its CRC
  logic                       tail_push;
  logic                       tail_valid;
  logic                       tail_crc_in;
  logic [       AGE_BITS-1:0] tail_age;
  logic [   ADDRESS_BITS-1:0] tail_address;
  logic [     WORD_WIDTH-1:0] tail_data;
  logic [     WORD_WIDTH-1:0] tail_patched;
  logic                       tail_ready;
  logic                       tail_must_go;
  logic                       tail_ahead;
  logic                       tail_first;
  logic                       tail_write;
  logic                       tail_selected;

  // Stream
  logic                       stream_active;
  logic [       SEQ_BITS-1:0] stream_seq;
  logic [      BEAT_BITS-1:0] stream_beat;
  logic [WORD_COUNT_BITS-1:0] stream_issued;
  logic                       beat_take;
  logic                       stream_end;
  logic                       head_consume;

  // Prefetch
  logic [       SEQ_BITS-1:0] prefetch_seq;
  logic [WORD_COUNT_BITS-1:0] prefetch_issued;
  logic                       prefetch_match;
  logic                       prefetch_drop;

  // Ring
  logic [     WORD_WIDTH-1:0] ring_data            [ RING_WORDS];
  logic [     RING_WORDS-1:0] ring_filled;
  logic [      RING_BITS-1:0] ring_head;
  logic [      RING_BITS-1:0] ring_tail;
  logic [        RING_BITS:0] ring_reserved;
  logic                       issued_valid;
  logic                       issued_prefetch;
  logic [      RING_BITS-1:0] issued_index;
  logic                       issued_keep;
  logic                       arriving_valid;
  logic                       arriving_prefetch;
  logic [      RING_BITS-1:0] arriving_index;
  logic                       arriving_keep;
  logic                       head_ready;
  logic [     WORD_WIDTH-1:0] head_data;

  // This cycle's view after a start or an end
  logic                       view_active;
  logic [       SEQ_BITS-1:0] view_seq;
  logic [WORD_COUNT_BITS-1:0] view_issued;
  // Not needed when a slot holds a single word
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORD_COUNT_BITS-1:0] view_consumed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WORD_COUNT_BITS-1:0] view_prefetch_issued;
  logic [      RING_BITS-1:0] view_tail;
  logic [        RING_BITS:0] view_reserved;
  logic [      RING_BITS-1:0] drop_words;

  // Read choice
  logic                       stream_wants;
  logic                       stream_urgent;
  logic                       prefetch_wants;
  logic [   ADDRESS_BITS-1:0] read_address;
  logic                       read_hazard;
  logic                       read_room;
  logic                       read_wanted;
  logic                       write_wanted;
  logic                       read_go;
  logic                       stream_read;
  logic                       prefetch_read;
  logic                       write_go;

  // Write staging
  assign write_index  = write_first ? '0 : write_beat;
  assign write_push   = write_valid & write_index[0] & (write_index != LAST_BEAT);
  assign tail_push    = write_valid & ~write_first & (write_beat == LAST_BEAT);
  assign push_address = word_address(write_seq, word_of_beat(write_index));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_seq  <= '0;
      write_beat <= '0;
    end else if (write_valid) begin
      write_beat <= write_index + 1'b1;
      if (write_first) begin
        write_seq <= next_seq;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid && !write_index[0]) begin
      even_beat <= write_data;
    end
  end

  // Write buffer, entry 0 is the oldest
  assign write_pop = write_go & ~tail_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_count <= '0;
    end else begin
      write_count <= write_count + 2'(write_push) - 2'(write_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (write_pop) begin
      write_buffer_data[0]    <= write_buffer_data[1];
      write_buffer_address[0] <= write_buffer_address[1];
    end
    if (write_push) begin
      if (write_count == 2'd0 || (write_count == 2'd1 && write_pop)) begin
        write_buffer_data[0]    <= {write_data, even_beat};
        write_buffer_address[0] <= push_address;
      end else begin
        write_buffer_data[1]    <= {write_data, even_beat};
        write_buffer_address[1] <= push_address;
      end
    end
  end

  // Last word. It becomes ready with its CRC, and also after a few cycles without one, so that a
  // lost CRC costs only that flit's replays and never blocks the port. It goes ahead of the write
  // buffer unless the buffer is full.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_valid  <= 1'b0;
      tail_crc_in <= 1'b0;
      tail_age    <= '0;
    end else begin
      if (tail_push) begin
        tail_valid  <= 1'b1;
        tail_crc_in <= 1'b0;
        tail_age    <= '0;
      end else begin
        if (tail_write) begin
          tail_valid <= 1'b0;
        end
        if (write_crc_valid) begin
          tail_crc_in <= 1'b1;
        end
        if (tail_age != '1) begin
          tail_age <= tail_age + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tail_push) begin
      tail_data    <= {write_data, even_beat};
      tail_address <= push_address;
    end else if (write_crc_valid) begin
      tail_data[CRC_LOW+:CRC_WIDTH] <= write_crc;
    end
  end

  always_comb begin
    tail_patched = tail_data;
    if (write_crc_valid) begin
      tail_patched[CRC_LOW+:CRC_WIDTH] = write_crc;
    end
  end

  assign tail_ready = tail_valid & (tail_crc_in | write_crc_valid | (tail_age == '1));
  assign tail_must_go = tail_valid & tail_push;
  assign tail_ahead = tail_ready & (write_count != 2'(WRITE_DEPTH));
  assign tail_first = tail_must_go | tail_ahead;
  assign tail_write = write_go & tail_first;

  // Word on the write port. Its value matters only in a writing cycle, so we choose it without
  // the read choice and this cycle's write beat, which would otherwise reach the check bits of
  // the macros through the encode. It equals tail_first whenever the port writes, because the
  // write buffer is never full as a last beat arrives, and with TAIL_AGED a last word that must go
  // is ready by then.
  assign tail_selected = tail_ahead | (tail_must_go & ~TAIL_AGED);

  // Stream and prefetch bookkeeping
  assign beat_take = replay_beat_valid & replay_beat_ready;
  assign stream_end = beat_take & (stream_beat == LAST_BEAT);
  assign head_consume = beat_take & stream_beat[0];
  assign prefetch_match = replay_pending & (prefetch_seq == replay_seq);
  assign prefetch_drop = (prefetch_issued != '0) & ~prefetch_match;
  assign drop_words = prefetch_drop ? RING_BITS'(prefetch_issued) : '0;

  // A start takes over the prefetched words when they belong to the started flit
  always_comb begin
    if (replay_start) begin
      view_active = 1'b1;
      view_seq = replay_seq;
      view_issued = prefetch_drop ? '0 : prefetch_issued;
      view_consumed = '0;
      view_prefetch_issued = '0;
    end else begin
      view_active = stream_active & ~stream_end;
      view_seq = stream_seq;
      view_issued = stream_issued;
      view_consumed = word_of_beat(stream_beat) + WORD_COUNT_BITS'(head_consume);
      view_prefetch_issued = prefetch_drop ? '0 : prefetch_issued;
    end
    view_tail = ring_sub(ring_tail, drop_words);
    view_reserved = ring_reserved - (RING_BITS + 1)'(drop_words) - (RING_BITS + 1)'(head_consume);
  end

  // Read choice. Stream reads that keep beats flowing go ahead of queued writes, every other
  // read waits for the write buffer to drain.
  assign stream_wants = view_active & (view_issued != ALL_WORDS);
  if (SLOT_WORDS > 1) begin : g_urgent
    assign stream_urgent = stream_wants
        & ((view_issued - view_consumed) <= WORD_COUNT_BITS'(URGENT_WORDS));
  end else begin : g_urgent_single
    // One word per slot: its read is always the next one the stream needs
    assign stream_urgent = stream_wants;
  end
  assign prefetch_wants = ~replay_start & replay_pending & ~stream_wants
      & (view_prefetch_issued != ALL_PREFETCH);

  always_comb begin
    if (stream_wants) begin
      read_address = word_address(view_seq, view_issued);
    end else begin
      read_address = word_address(replay_seq, view_prefetch_issued);
    end
    read_hazard = tail_valid & (tail_address == read_address);
    for (int entry = 0; entry < WRITE_DEPTH; entry++) begin
      if (2'(entry) < write_count && write_buffer_address[entry] == read_address) begin
        read_hazard = 1'b1;
      end
    end
  end

  assign read_room = view_reserved < RING_FULL;

  // A full write buffer must be written in this cycle, and so must a waiting last word that the
  // arriving one replaces. The second case carries the sequencer's write strobe, which arrives
  // late, so it is applied after the rest of the choice and simply forces a write.
  assign read_wanted = read_room & ~read_hazard
      & ((stream_urgent & (write_count != 2'(WRITE_DEPTH)))
      | ((stream_wants | prefetch_wants) & (write_count == '0) & ~tail_ready));
  assign write_wanted = ((write_count != '0) | tail_ahead) & ~read_wanted;
  assign read_go = read_wanted & ~tail_must_go;
  assign write_go = write_wanted | tail_must_go;
  assign stream_read = read_go & stream_wants;
  assign prefetch_read = read_go & ~stream_wants;

  // RAM port
  assign ram_enable = read_wanted | write_wanted | tail_must_go;
  assign ram_write_enable = write_go;
  always_comb begin
    if (tail_must_go) begin
      ram_address = tail_address;
    end else if (write_wanted) begin
      ram_address = tail_ahead ? tail_address : write_buffer_address[0];
    end else begin
      ram_address = read_address;
    end
    ram_write_data = tail_selected ? tail_patched : write_buffer_data[0];
  end

  // A word that cannot be corrected is replayed as read. Its stored CRC then fails at the far
  // end, as before the check bits, so the flags are not used.
  um_ram_1p_ecc #(
      .WORDS(RAM_WORDS),
      .WIDTH(WORD_WIDTH),
      .READ_STAGE(READ_STAGE)
  ) u_ram (
      .clk,
      .enable(ram_enable),
      .write_enable(ram_write_enable),
      .address(ram_address),
      .write_data(ram_write_data),
      .write_mask({WORD_WIDTH{1'b1}}),
      .read_data(ram_read_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .read_corrected(),
      .read_uncorrectable()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Reads in flight and ring. A read issued two cycles ago is on ram_read_data now and is
  // bypassed to the stream before it is written into its entry. A start takes over the prefetched words
  // still in flight, so they can no longer be dropped.
  assign issued_keep = issued_valid & ~(issued_prefetch & prefetch_drop);
  assign arriving_keep = arriving_valid & ~(arriving_prefetch & prefetch_drop);
  assign head_ready = ring_filled[ring_head] | (arriving_keep & (arriving_index == ring_head));
  assign head_data = ring_filled[ring_head] ? ring_data[ring_head] : ram_read_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_filled       <= '0;
      ring_head         <= '0;
      ring_tail         <= '0;
      ring_reserved     <= '0;
      issued_valid      <= 1'b0;
      issued_prefetch   <= 1'b0;
      issued_index      <= '0;
      arriving_valid    <= 1'b0;
      arriving_prefetch <= 1'b0;
      arriving_index    <= '0;
    end else begin
      for (int entry = 0; entry < RING_WORDS; entry++) begin
        if (ring_sub(RING_BITS'(entry), view_tail) < drop_words) begin
          ring_filled[entry] <= 1'b0;
        end
      end
      if (head_consume) begin
        ring_filled[ring_head] <= 1'b0;
        ring_head <= ring_add(ring_head, RING_BITS'(1));
      end
      if (arriving_keep) begin
        ring_filled[arriving_index] <= 1'b1;
      end
      ring_tail <= read_go ? ring_add(view_tail, RING_BITS'(1)) : view_tail;
      ring_reserved <= view_reserved + (RING_BITS + 1)'(read_go);
      issued_valid <= read_go;
      issued_prefetch <= ~stream_wants;
      issued_index <= view_tail;
      arriving_valid <= issued_keep;
      arriving_prefetch <= issued_prefetch & ~replay_start;
      arriving_index <= issued_index;
    end
  end

  always_ff @(posedge clk) begin
    if (arriving_keep) begin
      ring_data[arriving_index] <= ram_read_data;
    end
  end

  // Stream and prefetch state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_active   <= 1'b0;
      stream_seq      <= '0;
      stream_beat     <= '0;
      stream_issued   <= '0;
      prefetch_seq    <= '0;
      prefetch_issued <= '0;
    end else begin
      stream_active <= view_active;
      stream_issued <= view_issued + WORD_COUNT_BITS'(stream_read);
      if (replay_start) begin
        stream_seq  <= replay_seq;
        stream_beat <= '0;
      end else if (beat_take) begin
        stream_beat <= stream_beat + 1'b1;
      end
      prefetch_issued <= view_prefetch_issued + WORD_COUNT_BITS'(prefetch_read);
      if (prefetch_read && view_prefetch_issued == '0) begin
        prefetch_seq <= replay_seq;
      end
    end
  end

  // Stream beats
  assign replay_beat_valid = stream_active & head_ready;
  assign replay_beat_data = stream_beat[0] ? head_data[WORD_WIDTH-1:BEAT_WIDTH]
                                           : head_data[BEAT_WIDTH-1:0];
  assign replay_beat_last = stream_active & (stream_beat == LAST_BEAT);

  // Offer gate. A word counted in prefetch_issued was read in an earlier cycle, so it is on
  // ram_read_data or in the ring by the cycle after a start.
  assign offer_primed = prefetch_match & (prefetch_issued != '0);

  // A new flit must not be written into the slot the stream still reads
  assign slot_busy = stream_active & (stream_issued != ALL_WORDS)
      & (SLOT_BITS'(stream_seq) == SLOT_BITS'(next_seq));

endmodule
