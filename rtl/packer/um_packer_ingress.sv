// Ingress of one message class: a port register, AXI4-Stream checks and a three-beat skid queue.
// A taken beat goes straight from the port into a free data slot, with its TKEEP and TLAST in the
// port register, and is checked from there in the next cycle. The check annotates it with its
// dword count and whether it closes its message (by TLAST or by an abort), so the arbiter never
// looks at TKEEP. A first beat needs 16 rows of credit, one row is consumed per beat kept, and
// beats of a dropped or aborted message are discarded up to TLAST.
module um_packer_ingress
  import um_pkg::*;
  import um_packer_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    accept,
    input  logic                                                    flush,
    // AXI4-Stream sink
    input  logic                                                    s_tvalid,
    output logic                                                    s_tready,
    input  logic       [     BEAT_WIDTH-1:0]                        s_tdata,
    input  logic       [     KEEP_WIDTH-1:0]                        s_tkeep,
    input  logic                                                    s_tlast,
    // Credit
    input  logic       [ROW_COUNT_WIDTH-1:0]                        rows_available,
    output logic                                                    row_consume,
    // Skid entries to the arbiter, entry 0 is the head
    output logic       [                1:0]                        entry_valid,
    output beat_info_t [                1:0]                        entry_info,
    output logic       [                1:0][       BEAT_WIDTH-1:0] entry_data,
    output logic       [                1:0][BEAT_PARITY_WIDTH-1:0] entry_parity,
    input  logic       [                1:0]                        pop_count,
    // Events
    output logic                                                    drop_event,
    output logic                                                    abort_event,
    output logic                                                    message_taken,
    output logic                                                    message_cancelled
);

  localparam int unsigned BEAT_COUNT_WIDTH = $clog2(MAX_MESSAGE_BEATS);
  // The beat in the port register is checked one cycle after it is taken, so the queue needs a
  // third entry (and slot) to take a beat in every cycle while the arbiter pops one per cycle.
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned SLOT_WIDTH = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [QUEUE_DEPTH-1:0]                 valid;
    beat_info_t [QUEUE_DEPTH-1:0]           info;
    logic [QUEUE_DEPTH-1:0][SLOT_WIDTH-1:0] slot;
    logic [QUEUE_COUNT_WIDTH-1:0]           count;
  } queue_t;

  // Port register
  logic                                                      beat_valid_q;
  logic       [       KEEP_WIDTH-1:0]                        beat_keep_q;
  logic                                                      beat_last_q;
  logic       [       SLOT_WIDTH-1:0]                        beat_slot_q;
  logic                                                      beat_in_flush_q;
  logic       [      QUEUE_DEPTH-1:0][       BEAT_WIDTH-1:0] slot_data_q;
  logic       [      QUEUE_DEPTH-1:0][BEAT_PARITY_WIDTH-1:0] slot_parity_q;

  // Checked beats
  logic       [      QUEUE_DEPTH-1:0]                        queue_valid_q;
  beat_info_t [      QUEUE_DEPTH-1:0]                        queue_info_q;
  logic       [      QUEUE_DEPTH-1:0][       SLOT_WIDTH-1:0] queue_slot_q;
  logic       [QUEUE_COUNT_WIDTH-1:0]                        queue_count_q;

  // Message state
  logic                                                      source_open_q;
  logic                                                      in_message_q;
  logic                                                      draining_q;
  logic       [ BEAT_COUNT_WIDTH-1:0]                        beat_count_q;
  logic                                                      consume_q;

  logic                                                      take;
  logic       [      QUEUE_DEPTH-1:0]                        slot_used;
  logic                                                      slot_free;
  logic       [       SLOT_WIDTH-1:0]                        free_slot;
  logic                                                      space_ok;
  logic                                                      drain_ok;
  logic                                                      ending;
  logic                                                      first_beat;
  logic                                                      keep_prefix;
  logic       [DWORD_COUNT_WIDTH-1:0]                        prefix_dwords;
  logic       [                  5:0]                        kept_bytes;
  logic                                                      too_short;
  logic                                                      push;
  logic                                                      push_kept;
  beat_info_t                                                push_info;
  logic                                                      in_message_d;
  logic                                                      draining_d;
  logic       [ BEAT_COUNT_WIDTH-1:0]                        beat_count_d;
  queue_t     [                  3:0]                        popped;
  queue_t                                                    queue_next;
  logic       [                  2:0]                        rows_enough;
  logic                                                      rows_ok;

  // Slots held by the queue and the port register
  always_comb begin
    slot_used = '0;
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      if (queue_valid_q[e]) begin
        slot_used[queue_slot_q[e]] = 1'b1;
      end
    end
    if (beat_valid_q) begin
      slot_used[beat_slot_q] = 1'b1;
    end
    slot_free = 1'b0;
    free_slot = '0;
    for (int s = QUEUE_DEPTH - 1; s >= 0; s--) begin
      if (!slot_used[s]) begin
        slot_free = 1'b1;
        free_slot = SLOT_WIDTH'(s);
      end
    end
  end

  // Ready comes from registered state and the credit input only. A beat that follows a beat
  // being discarded is taken without space because it is discarded too.
  assign space_ok = (QUEUE_COUNT_WIDTH + 1)'(queue_count_q) + (QUEUE_COUNT_WIDTH + 1)'(beat_valid_q)
      <= (QUEUE_COUNT_WIDTH + 1)'(QUEUE_DEPTH - 1);
  assign drain_ok = draining_q & source_open_q;
  assign s_tready = rst_n & accept & (drain_ok | (space_ok & (source_open_q | rows_ok)));
  assign take = s_tvalid & s_tready;
  assign row_consume = consume_q;

  // Port register and data slots. The parity is taken at the port and travels with the data up
  // to the sequencer's CRC input, so an upset of the stored data is caught there.
  always_ff @(posedge clk) begin
    beat_keep_q     <= s_tkeep;
    beat_last_q     <= s_tlast;
    beat_slot_q     <= free_slot;
    beat_in_flush_q <= flush;
    for (int unsigned s = 0; s < QUEUE_DEPTH; s++) begin
      if (take && slot_free && free_slot == SLOT_WIDTH'(s)) begin
        slot_data_q[s]   <= s_tdata;
        slot_parity_q[s] <= beat_parity(s_tdata);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q  <= 1'b0;
      source_open_q <= 1'b0;
    end else begin
      beat_valid_q <= take;
      if (take) begin
        source_open_q <= ~s_tlast;
      end
    end
  end

  // A beat taken in a session-end cycle is checked in the next one, and ends with the session
  // as if it had been checked in that cycle.
  assign ending = flush | (beat_valid_q & beat_in_flush_q);
  assign first_beat = ~in_message_q;

  // TKEEP: a run of whole dwords from byte 0
  always_comb begin
    keep_prefix   = 1'b0;
    prefix_dwords = '0;
    for (int unsigned d = 1; d <= BEAT_DWORDS; d++) begin
      if (beat_keep_q == KEEP_WIDTH'((64'(1) << (4 * d)) - 1)) begin
        keep_prefix   = 1'b1;
        prefix_dwords = DWORD_COUNT_WIDTH'(d);
      end
    end
  end

  // Kept bytes
  always_comb begin
    kept_bytes = '0;
    for (int unsigned b = 0; b < KEEP_WIDTH; b++) begin
      kept_bytes = kept_bytes + 6'(beat_keep_q[b]);
    end
  end

  assign too_short = kept_bytes < 6'(MIN_MESSAGE_DWORDS * 4);

  // Beat checks
  always_comb begin
    push              = 1'b0;
    push_info         = '{last: 1'b0, aborted: 1'b0, dwords: DWORD_COUNT_WIDTH'(BEAT_DWORDS)};
    in_message_d      = in_message_q;
    draining_d        = draining_q;
    beat_count_d      = beat_count_q;
    drop_event        = 1'b0;
    abort_event       = 1'b0;
    message_taken     = 1'b0;
    message_cancelled = 1'b0;

    if (beat_valid_q) begin
      if (draining_q) begin
        if (beat_last_q) begin
          draining_d   = 1'b0;
          in_message_d = 1'b0;
        end
      end else if (beat_last_q && first_beat && too_short) begin
        drop_event = 1'b1;
      end else if (beat_last_q) begin
        push              = 1'b1;
        push_info.last    = 1'b1;
        push_info.aborted = ~keep_prefix;
        push_info.dwords  = keep_prefix ? prefix_dwords : DWORD_COUNT_WIDTH'(BEAT_DWORDS);
        in_message_d      = 1'b0;
        beat_count_d      = '0;
      end else if (beat_keep_q != '1
          || beat_count_q == BEAT_COUNT_WIDTH'(MAX_MESSAGE_BEATS - 1)) begin
        // The beat that breaks the rules closes the message as its abort carrier
        push              = 1'b1;
        push_info.last    = 1'b1;
        push_info.aborted = 1'b1;
        in_message_d      = 1'b1;
        draining_d        = 1'b1;
        beat_count_d      = '0;
      end else begin
        push         = 1'b1;
        in_message_d = 1'b1;
        beat_count_d = beat_count_q + 1'b1;
      end
      abort_event       = push & push_info.aborted;
      message_taken     = push & first_beat & ~push_info.aborted;
      message_cancelled = push & ~first_beat & push_info.aborted;
    end

    // A session end discards the rest of a message the source is still sending
    if (ending && in_message_d && !draining_d) begin
      draining_d   = 1'b1;
      beat_count_d = '0;
    end
  end

  assign push_kept = push & ~ending;

  // Skid queue
  // The next queue is built for every pop count, so the arbiter's pop count, which comes late in
  // the cycle, only selects one of them.
  always_comb begin
    for (int unsigned p = 0; p < 4; p++) begin
      popped[p].count = queue_count_q - QUEUE_COUNT_WIDTH'(p);
      popped[p].valid = '0;
      popped[p].info  = queue_info_q;
      popped[p].slot  = queue_slot_q;
    end
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      for (int unsigned s = e; s < QUEUE_DEPTH; s++) begin
        popped[s-e].info[e] = queue_info_q[s];
        popped[s-e].slot[e] = queue_slot_q[s];
      end
    end
    for (int unsigned p = 0; p < 4; p++) begin
      for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
        popped[p].valid[e] = QUEUE_COUNT_WIDTH'(e) < popped[p].count;
      end
      if (push_kept) begin
        popped[p].valid[popped[p].count] = 1'b1;
        popped[p].info[popped[p].count]  = push_info;
        popped[p].slot[popped[p].count]  = beat_slot_q;
      end
      popped[p].count = popped[p].count + QUEUE_COUNT_WIDTH'(push_kept);
    end
  end

  assign queue_next = popped[pop_count];

  always_ff @(posedge clk) begin
    queue_info_q <= queue_next.info;
    queue_slot_q <= queue_next.slot;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      queue_valid_q <= '0;
      queue_count_q <= '0;
    end else begin
      queue_valid_q <= queue_next.valid;
      queue_count_q <= queue_next.count;
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_entry
    assign entry_valid[e]  = queue_valid_q[e];
    assign entry_info[e]   = queue_info_q[e];
    assign entry_data[e]   = slot_data_q[queue_slot_q[e]];
    assign entry_parity[e] = slot_parity_q[queue_slot_q[e]];
  end

  // Rows left once the beats reported in this cycle and held in the port register are counted.
  // The credit input is compared with each threshold that those beats can make, and they only
  // select the result, so no subtraction sits on the path from the credit input to TREADY.
  for (genvar k = 0; k < 3; k++) begin : g_rows
    assign rows_enough[k] = rows_available >= ROW_COUNT_WIDTH'(START_CREDIT_ROWS + k);
  end

  assign rows_ok = rows_enough[2'(consume_q)+2'(beat_valid_q)];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_message_q <= 1'b0;
      draining_q   <= 1'b0;
      beat_count_q <= '0;
    end else begin
      in_message_q <= in_message_d;
      draining_q   <= draining_d;
      beat_count_q <= beat_count_d;
    end
  end

  // A flipped consume would move the transmit credit by a row for the rest of the session
  um_vote_reg #(
      .WIDTH(1)
  ) u_consume (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (push_kept),
      .q   (consume_q)
  );

endmodule
