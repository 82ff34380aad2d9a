// Output buffer of the transmit sequencer, with the late link-control merge.
// Beats wait here with zero link control. The checker's choice and the grant counters,
// registered here one cycle before, are placed into beat 0 in the cycle the distributor
// takes it, and their CRC contribution, formed from a copy of the link control that beat 0
// carried, is added to the CRC field when beat 7 leaves. The offer and the head's flags are
// registered from the buffer's next state, so the handshake to the lanes starts at flops. A
// retrain flushes the buffer and the flit being fetched once the flit on the lanes is
// complete, and pointers that claim more beats than the buffer holds empty it.
module um_lc_merge
  import um_pkg::*;
  import um_crc64_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Framed beats with zero link control
    input logic                        in_valid,
    input logic                        in_first,
    input logic                        in_last,
    input flit_type_e                  in_type,
    input logic                        in_replay,
    input logic       [BEAT_WIDTH-1:0] in_data,
    input logic       [          63:0] in_crc,
    input logic                        discard,
    input logic                        retrain,
    input logic                        session_end,
    input logic                        fetching,

    // Mode that the next cycle's offer is made in
    input tx_mode_e              next_mode,
          um_tx_lc_if.sequencer  tx_lc,
          um_credit_if.sequencer credit,
          um_tx_beat_if.source   beat_out,

    output logic beat_taken,
    output logic first_taken,
    output logic flit_sent,
    output logic flush,
    output logic empty
);

  localparam int unsigned DEPTH = BEATS_PER_FLIT;
  localparam int unsigned INDEX_WIDTH = $clog2(DEPTH);
  localparam int unsigned POINTER_WIDTH = INDEX_WIDTH + 1;
  localparam int unsigned CRC_WIDTH = 64;
  localparam int unsigned CRC_LOW = (CRC_BYTE % BEAT_BYTES) * 8;
  localparam int unsigned LINK_CTRL_LOW = LINK_CTRL_BYTE * 8;
  localparam int unsigned LINK_CTRL_WIDTH = $bits(link_ctrl_t);

  typedef struct packed {
    logic       first;
    logic       last;
    flit_type_e flit_type;
  } flags_t;

  typedef struct packed {
    logic [BEAT_WIDTH-1:0] data;
    flags_t                flags;
  } entry_t;

  entry_t                           entries             [DEPTH];
  logic       [     BEAT_WIDTH-1:0] head_data;
  entry_t                           incoming;
  logic       [  POINTER_WIDTH-1:0] write_pointer;
  logic       [  POINTER_WIDTH-1:0] read_pointer;
  logic       [  POINTER_WIDTH-1:0] newest_pointer;
  logic                             newest_waiting;
  logic       [  POINTER_WIDTH-1:0] write_pointer_next;
  logic       [  POINTER_WIDTH-1:0] read_pointer_next;
  logic       [  POINTER_WIDTH-1:0] newest_pointer_next;
  logic                             newest_waiting_next;
  logic                             not_empty;
  logic       [  POINTER_WIDTH-1:0] occupancy;
  logic                             overfull;
  logic       [  POINTER_WIDTH-1:0] occupancy_next;
  flags_t                           head_flags;
  flags_t                           head_flags_next;
  logic                             offer;
  logic                             offer_next;
  logic                             mode_allows_next;
  logic                             sending;
  logic                             flush_pending;
  logic                             flush_now;
  logic                             carries_link_ctrl;
  link_ctrl_t                       link_ctrl_now;
  logic       [LINK_CTRL_WIDTH-1:0] link_ctrl_vote;
  link_ctrl_t                       link_ctrl;
  logic                             link_ctrl_slot;
  link_ctrl_t                       link_ctrl_sent;
  logic       [      CRC_WIDTH-1:0] correction;
  logic                             link_ctrl_taken;
  logic       [      SEQ_WIDTH-1:0] head_seq;
  logic       [      SEQ_WIDTH-1:0] unsent_seq;
  logic                             head_unsent;

  // Buffer write, with the CRC placed into beat 7. A replay sends the CRC stored with its
  // first transmission instead, so an upset of the slot fails the CRC at the far end.
  always_comb begin
    incoming = '{data: in_data, flags: '{first: in_first, last: in_last, flit_type: in_type}};
    if (in_last && !in_replay) begin
      incoming.data[CRC_LOW+:CRC_WIDTH] = in_crc;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      entries[write_pointer[INDEX_WIDTH-1:0]] <= incoming;
    end
  end

  // A discard rewinds the write pointer to the first beat of the newest flit, which
  // is always the last flit in the buffer
  always_comb begin
    write_pointer_next  = write_pointer;
    read_pointer_next   = read_pointer;
    newest_pointer_next = newest_pointer;
    newest_waiting_next = newest_waiting;
    if (flush) begin
      read_pointer_next   = write_pointer;
      newest_waiting_next = 1'b0;
    end else begin
      if (first_taken) begin
        newest_waiting_next = 1'b0;
      end
      if (discard && newest_waiting) begin
        write_pointer_next  = newest_pointer;
        newest_waiting_next = 1'b0;
      end else if (in_valid) begin
        write_pointer_next = write_pointer + 1'b1;
        if (in_first) begin
          newest_pointer_next = write_pointer;
          newest_waiting_next = 1'b1;
        end
      end
      if (overfull) begin
        read_pointer_next = write_pointer;
      end else if (beat_taken) begin
        read_pointer_next = read_pointer + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer  <= '0;
      read_pointer   <= '0;
      newest_pointer <= '0;
      newest_waiting <= 1'b0;
    end else begin
      write_pointer  <= write_pointer_next;
      read_pointer   <= read_pointer_next;
      newest_pointer <= newest_pointer_next;
      newest_waiting <= newest_waiting_next;
    end
  end

  // Head of the buffer
  assign head_data = entries[read_pointer[INDEX_WIDTH-1:0]].data;
  assign not_empty = write_pointer != read_pointer;
  assign empty = ~not_empty;

  // The write pointer never runs more than DEPTH ahead, so a larger count is an upset
  assign occupancy = write_pointer - read_pointer;
  assign overfull = occupancy > POINTER_WIDTH'(DEPTH);

  // Next head flags, taken from the beat written now when it lands at the next read pointer
  always_comb begin
    if (in_valid && read_pointer_next[INDEX_WIDTH-1:0] == write_pointer[INDEX_WIDTH-1:0]) begin
      head_flags_next = incoming.flags;
    end else begin
      head_flags_next = entries[read_pointer_next[INDEX_WIDTH-1:0]].flags;
    end
  end

  // Next offer. A flit starts only in a slot of the right mode.
  assign occupancy_next = write_pointer_next - read_pointer_next;

  always_comb begin
    if (head_flags_next.flit_type == FLIT_CONTROL) begin
      mode_allows_next = (next_mode == TX_MODE_CONTROL) || (next_mode == TX_MODE_FLITS);
    end else begin
      mode_allows_next = next_mode == TX_MODE_FLITS;
    end
  end

  assign offer_next = ~flush_now & (occupancy_next != '0)
      & (occupancy_next <= POINTER_WIDTH'(DEPTH)) & (~head_flags_next.first | mode_allows_next);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer      <= 1'b0;
      head_flags <= '{first: 1'b0, last: 1'b0, flit_type: FLIT_CONTROL};
    end else begin
      offer      <= offer_next;
      head_flags <= head_flags_next;
    end
  end

  // The reset term keeps the port closed in the first cycle of a reset
  assign beat_out.valid = rst_n & offer;
  assign beat_out.first = head_flags.first;
  assign beat_out.last = head_flags.last;
  assign beat_taken = beat_out.valid & beat_out.ready;
  assign first_taken = beat_taken & head_flags.first;
  assign carries_link_ctrl = head_flags.flit_type != FLIT_CONTROL;

  // A payload flit counts as sent the first time its beat 0 leaves. Numbers leave in order
  // apart from replays, so that is when its number is at or after the lowest number not yet
  // sent in this session. A new flit that a retrain flushed before it left is counted when
  // it leaves in the go-back after link-up.
  assign head_seq = head_data[SEQ_WIDTH-1:0];
  assign head_unsent = seq_at_or_after(unsent_seq, head_seq);
  assign flit_sent = first_taken & (head_flags.flit_type == FLIT_PAYLOAD) & head_unsent;

  // Voted, because one flip would leave flits out of FLITS_SENT, or count replays, for as many
  // numbers as it moved the mark
  um_vote_reg #(
      .WIDTH(SEQ_WIDTH)
  ) u_unsent_seq (
      .clk,
      .rst_n,
      .load(session_end | flit_sent),
      .d   (session_end ? '0 : head_seq + 1'b1),
      .q   (unsent_seq)
  );

  // The taken report goes out one cycle late, to keep the lane units' ready out of the receive
  // checker's state. The checker applies it to its copy of the choice that beat 0 carried. It is
  // voted because one flip drops a queued NAK or go-back, or sends one twice.
  um_vote_reg #(
      .WIDTH(1)
  ) u_link_ctrl_taken (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (first_taken & carries_link_ctrl),
      .q   (link_ctrl_taken)
  );

  assign tx_lc.taken   = rst_n & link_ctrl_taken;

  // Link control, registered in every cycle and placed as it stood in the cycle before
  // beat 0 is taken. The inputs arrive late and the field mux sits at the output port, so
  // a direct path had no margin. The receive checker applies the taken report to that same
  // older choice. The copies are voted, because one flip would acknowledge flits never
  // received under a good CRC. They are loaded in reset as well, so the vote has no reset.
  assign link_ctrl_now = '{credit: credit.grant_counter, seq: tx_lc.seq, kind: tx_lc.kind};

  um_vote_reg #(
      .WIDTH(LINK_CTRL_WIDTH)
  ) u_link_ctrl (
      .clk,
      .rst_n(1'b1),
      .load (1'b1),
      .d    (link_ctrl_now),
      .q    (link_ctrl_vote)
  );

  assign link_ctrl = link_ctrl_t'(link_ctrl_vote);
  assign link_ctrl_slot = head_flags.first & carries_link_ctrl;

  always_comb begin
    beat_out.data = head_data;
    if (link_ctrl_slot) begin
      beat_out.data[LINK_CTRL_LOW+:LINK_CTRL_WIDTH] = link_ctrl;
    end
    if (head_flags.last) begin
      beat_out.data[CRC_LOW+:CRC_WIDTH] = head_data[CRC_LOW+:CRC_WIDTH] ^ correction;
    end
  end

  // Retrain flush. A flit that has started is finished first, unless the next flit is at
  // the head or nothing more is coming, which happens only after an upset. The flush is
  // registered to keep it off the decision path, which is safe because no flit can start
  // while retraining.
  assign flush_now = (retrain | flush_pending)
      & (~sending | (not_empty & head_flags.first) | (~not_empty & ~fetching));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sending       <= 1'b0;
      flush_pending <= 1'b0;
      flush         <= 1'b0;
    end else begin
      if (flush) begin
        sending <= 1'b0;
      end else if (beat_taken) begin
        sending <= ~head_flags.last;
      end
      flush_pending <= (retrain | flush_pending) & ~flush_now;
      flush         <= flush_now;
    end
  end

  // CRC contribution of the link control, added when beat 7 leaves. The link control is
  // kept as it left on the port and the contribution is formed from the copy, so the link
  // control register drives the field mux and the copy but none of the CRC rows.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_ctrl_sent <= '0;
    end else if (first_taken) begin
      link_ctrl_sent <= link_ctrl_slot ? beat_out.data[LINK_CTRL_LOW+:LINK_CTRL_WIDTH] : '0;
    end
  end

  always_comb begin
    for (int row = 0; row < CRC_WIDTH; row++) begin
      correction[row] = ^(link_ctrl_sent & CRC_LINK_CTRL_ROWS[row]);
    end
  end

endmodule
