// Ingress of one message class: a port register, AXI4-Stream checks and a three-beat skid queue.
// A taken beat goes straight from the port into a free data slot, with its TKEEP and TLAST in the
// port register, and is checked from there in the next cycle. The check annotates it with its
// dword count and whether it closes its message (by TLAST or by an abort), so the arbiter never
// looks at TKEEP, and the port register and skid entries keep parity over these fields. A first
// beat needs 16 rows of credit, one row is consumed per beat kept, and beats of a dropped or
// aborted message are discarded up to TLAST.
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
    output logic                                                    message_cancelled,
    output logic                                                    framing_fault
);

  localparam int unsigned BEAT_COUNT_WIDTH = $clog2(MAX_MESSAGE_BEATS);
  // The beat in the port register is checked one cycle after it is taken, so the queue needs a
  // third entry (and slot) to take a beat in every cycle while the arbiter pops one per cycle.
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned SLOT_WIDTH = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned KEEP_HALF = KEEP_WIDTH / 2;
  localparam int unsigned PORT_PARITY_WIDTH = 3;

  typedef struct packed {
    logic [QUEUE_DEPTH-1:0]                 valid;
    beat_info_t [QUEUE_DEPTH-1:0]           info;
    logic [QUEUE_DEPTH-1:0][SLOT_WIDTH-1:0] slot;
    logic [QUEUE_DEPTH-1:0]                 parity;
    logic [QUEUE_COUNT_WIDTH-1:0]           count;
  } queue_t;

  // Port register parity: one bit per half of TKEEP, and one over TLAST, the slot and the
  // session-end flag
  function automatic logic [PORT_PARITY_WIDTH-1:0] port_parity(
      input logic [KEEP_WIDTH-1:0] keep, input logic last, input logic [SLOT_WIDTH-1:0] slot,
      input logic in_flush);
    return {^{last, slot, in_flush}, ^keep[KEEP_WIDTH-1:KEEP_HALF], ^keep[KEEP_HALF-1:0]};
  endfunction

  // Skid entry parity over the beat's framing and its slot
  function automatic logic info_parity(input beat_info_t info, input logic [SLOT_WIDTH-1:0] slot);
    return ^{info, slot};
  endfunction

  // Port register
  logic                                                      beat_valid_q;
  logic       [       KEEP_WIDTH-1:0]                        beat_keep_q;
  logic                                                      beat_last_q;
  logic       [       SLOT_WIDTH-1:0]                        beat_slot_q;
  logic                                                      beat_in_flush_q;
  logic       [PORT_PARITY_WIDTH-1:0]                        port_parity_q;
  logic       [      QUEUE_DEPTH-1:0][       BEAT_WIDTH-1:0] slot_data_q;
  logic       [      QUEUE_DEPTH-1:0][BEAT_PARITY_WIDTH-1:0] slot_parity_q;

  // Checked beats
  logic       [      QUEUE_DEPTH-1:0]                        queue_valid_q;
  beat_info_t [      QUEUE_DEPTH-1:0]                        queue_info_q;
  logic       [      QUEUE_DEPTH-1:0][       SLOT_WIDTH-1:0] queue_slot_q;
  logic       [      QUEUE_DEPTH-1:0]                        queue_parity_q;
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
  logic                                                      push_parity;
  logic                                                      in_message_d;
  logic                                                      draining_d;
  logic       [ BEAT_COUNT_WIDTH-1:0]                        beat_count_d;
  queue_t     [                  3:0]                        popped;
  queue_t                                                    queue_next;
  logic       [                  2:0]                        rows_enough;
  logic                                                      rows_ok;
  logic                                                      port_fault;
  logic                                                      queue_fault;
  logic       [      QUEUE_DEPTH-1:0]                        counted;
  logic       [      QUEUE_DEPTH-1:0]                        entry_intact;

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
    port_parity_q   <= port_parity(s_tkeep, s_tlast, free_slot, flush);
    for (int unsigned s = 0; s < QUEUE_DEPTH; s++) begin
      if (take && slot_free && free_slot == SLOT_WIDTH'(s)) begin
        slot_data_q[s]   <= s_tdata;
        slot_parity_q[s] <= beat_parity(s_tdata);
      end
    end
  end

  // A flipped valid would insert or lose a beat
  um_vote_reg #(
      .WIDTH(1)
  ) u_beat_valid (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (take),
      .q   (beat_valid_q)
  );

  // An upset here only admits a first beat without the credit check, or holds a later beat for
  // it, so this flag keeps one copy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source_open_q <= 1'b0;
    end else if (take) begin
      source_open_q <= ~s_tlast;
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

  assign push_kept   = push & ~ending;
  assign push_parity = info_parity(push_info, beat_slot_q);

  // Skid queue
  // The next queue is built for every pop count, so the arbiter's pop count, which comes late in
  // the cycle, only selects one of them.
  always_comb begin
    for (int unsigned p = 0; p < 4; p++) begin
      popped[p].count  = queue_count_q - QUEUE_COUNT_WIDTH'(p);
      popped[p].valid  = '0;
      popped[p].info   = queue_info_q;
      popped[p].slot   = queue_slot_q;
      popped[p].parity = queue_parity_q;
    end
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      for (int unsigned s = e; s < QUEUE_DEPTH; s++) begin
        popped[s-e].info[e]   = queue_info_q[s];
        popped[s-e].slot[e]   = queue_slot_q[s];
        popped[s-e].parity[e] = queue_parity_q[s];
      end
    end
    for (int unsigned p = 0; p < 4; p++) begin
      for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
        popped[p].valid[e] = QUEUE_COUNT_WIDTH'(e) < popped[p].count;
      end
      if (push_kept) begin
        popped[p].valid[popped[p].count]  = 1'b1;
        popped[p].info[popped[p].count]   = push_info;
        popped[p].slot[popped[p].count]   = beat_slot_q;
        popped[p].parity[popped[p].count] = push_parity;
      end
      popped[p].count = popped[p].count + QUEUE_COUNT_WIDTH'(push_kept);
    end
  end

  assign queue_next = popped[pop_count];

  always_ff @(posedge clk) begin
    queue_info_q   <= queue_next.info;
    queue_slot_q   <= queue_next.slot;
    queue_parity_q <= queue_next.parity;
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

  // Framing checks
  // A beat whose framing or slot is wrong would be placed with good data parity, so the port
  // register is checked while it holds a beat, and every valid entry in every cycle. The valid
  // flags must also match the count. A check that fails in a session-end cycle still counts for
  // the port register, whose beat decides whether the next session starts by draining.
  always_comb begin
    port_fault = beat_valid_q &&
        port_parity(beat_keep_q, beat_last_q, beat_slot_q, beat_in_flush_q) != port_parity_q;
    queue_fault = 1'b0;
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      counted[e] = QUEUE_COUNT_WIDTH'(e) < queue_count_q;
      entry_intact[e] = info_parity(queue_info_q[e], queue_slot_q[e]) == queue_parity_q[e];
      if (queue_valid_q[e] != counted[e] || (queue_valid_q[e] && !entry_intact[e])) begin
        queue_fault = 1'b1;
      end
    end
  end

  assign framing_fault = port_fault | (queue_fault & ~flush);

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

  // Message state
  // A flipped flag or count drains a good message, passes the rest of a dropped one as a new
  // message, or aborts a good one, so each is voted.
  um_vote_reg #(
      .WIDTH(1)
  ) u_in_message (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (in_message_d),
      .q   (in_message_q)
  );

  um_vote_reg #(
      .WIDTH(1)
  ) u_draining (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (draining_d),
      .q   (draining_q)
  );

  um_vote_reg #(
      .WIDTH(BEAT_COUNT_WIDTH)
  ) u_beat_count (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (beat_count_d),
      .q   (beat_count_q)
  );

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
