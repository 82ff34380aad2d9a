// Link control to send next: a pending go-back NAK for E, then the lowest queued selective
// NAK unless the two flits before both carried a NAK, then the ACK of E - 1. The choice is
// registered, so it trails the receiver state by one cycle, and it is kept while `keep` is
// high. The sequencer registers it again and reports a taken choice one cycle after its beat 0
// left, so the report is applied to the choice of two cycles before, judged with the state of
// the cycle the beat left.
module um_lc_select
  import um_pkg::*;
  import um_rx_check_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic     [SEQ_WIDTH-1:0] expected_seq,
    input  window_t                  pending,
    input  window_t                  nak_mask,
    input  logic                     goback_pending,
    input  logic                     keep,
    input  logic                     taken,
    output lc_kind_e                 kind,
    output logic     [SEQ_WIDTH-1:0] seq,
    output window_t                  unqueue_mask,
    output logic                     goback_taken,
    output logic                     nak_sent,
    output logic                     goback_sent
);

  localparam int unsigned HISTORY_LENGTH = 2;

  typedef struct packed {
    logic  nak;
    logic  goback;
    logic  unqueue;
    slot_t slot;
    logic  goback_clear;
    logic  counted;
  } offered_t;

  logic     [  HISTORY_LENGTH-1:0] nak_history;
  logic     [  HISTORY_LENGTH-1:0] history_next;
  slot_t                           oldest_distance;
  lc_kind_e                        kind_next;
  logic     [$bits(lc_kind_e)-1:0] kind_vote;
  logic     [       SEQ_WIDTH-1:0] seq_next;
  logic     [$bits(lc_kind_e)-1:0] sent_kind_vote;
  lc_kind_e                        sent_kind;
  logic     [       SEQ_WIDTH-1:0] sent_seq;
  logic                            carries_nak;
  logic     [       SEQ_WIDTH-1:0] offer_distance;
  offered_t                        offered_next;
  offered_t                        offered;

  assign oldest_distance = first_set_from(pending, slot_t'(expected_seq));

  // The kept choice goes through the ACK leg, because a load multiplexer in front of the choice
  // registers would add a level behind the NAK search, their longest path
  always_comb begin
    if (goback_pending && !keep) begin
      kind_next = LC_GOBACK;
      seq_next  = expected_seq;
    end else if (pending != '0 && nak_history != 2'b11 && !keep) begin
      kind_next = LC_NAK;
      seq_next  = expected_seq + SEQ_WIDTH'(oldest_distance);
    end else begin
      kind_next = keep ? kind : LC_ACK;
      seq_next  = keep ? seq : expected_seq - 1'b1;
    end
  end

  // Choice registers
  // Both are voted because one flipped bit in them would acknowledge flits never received, and
  // the far end would free them and ignore the NAKs that follow.
  um_vote_reg #(
      .WIDTH($bits(lc_kind_e)),
      .RESET_VALUE($bits(lc_kind_e)'(LC_ACK))
  ) u_kind (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (kind_next),
      .q   (kind_vote)
  );

  assign kind = lc_kind_e'(kind_vote);

  um_vote_reg #(
      .WIDTH(SEQ_WIDTH),
      .RESET_VALUE({SEQ_WIDTH{1'b1}})
  ) u_seq (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (seq_next),
      .q   (seq)
  );

  // Choice as the sequencer holds it, one cycle behind the offer. Voted like the offer,
  // because it decides which NAK a report takes out of the queue.
  um_vote_reg #(
      .WIDTH($bits(lc_kind_e)),
      .RESET_VALUE($bits(lc_kind_e)'(LC_ACK))
  ) u_sent_kind (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (kind),
      .q   (sent_kind_vote)
  );

  assign sent_kind = lc_kind_e'(sent_kind_vote);

  um_vote_reg #(
      .WIDTH(SEQ_WIDTH),
      .RESET_VALUE({SEQ_WIDTH{1'b1}})
  ) u_sent_seq (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (seq),
      .q   (sent_seq)
  );

  // Choice in beat 0, kept for the next cycle's taken report. What the report will change is
  // decided with the state of the cycle the beat left, so a NAK queued again, a go-back raised
  // or a history clear in that cycle still wins over the take, as if it had been reported then.
  // A choice made just before E moved may name a number now behind E, whose slot already
  // stands for a number 32 further on, so the dequeue is limited to the window.
  assign offer_distance = sent_seq - expected_seq;

  always_comb begin
    offered_next.nak = sent_kind == LC_NAK;
    offered_next.goback = sent_kind == LC_GOBACK;
    offered_next.unqueue = sent_kind == LC_NAK && offer_distance < SEQ_WIDTH'(WINDOW)
        && !nak_mask[slot_t'(sent_seq)];
    offered_next.slot = slot_t'(sent_seq);
    offered_next.goback_clear = sent_kind == LC_GOBACK && goback_pending;
    offered_next.counted = !clear;
  end

  // The copy is voted, because a flipped bit in the cycle of a report would drop a queued NAK
  // or go-back, or count a NAK that was never sent
  um_vote_reg #(
      .WIDTH($bits(offered_t))
  ) u_offered (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (offered_next),
      .q   (offered)
  );

  // Taken choice
  assign carries_nak  = offered.nak || offered.goback;
  assign goback_taken = taken && offered.goback_clear;
  assign unqueue_mask = (taken && offered.unqueue) ? slot_bit(offered.slot) : '0;

  // NAK history, voted so that an upset cannot hold back a queued NAK or let a third one
  // follow two others
  assign history_next = clear ? '0 : {nak_history[0], carries_nak};

  um_vote_reg #(
      .WIDTH(HISTORY_LENGTH)
  ) u_nak_history (
      .clk,
      .rst_n,
      .load(clear || (taken && offered.counted)),
      .d   (history_next),
      .q   (nak_history)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nak_sent    <= 1'b0;
      goback_sent <= 1'b0;
    end else begin
      nak_sent    <= taken && offered.nak;
      goback_sent <= taken && offered.goback;
    end
  end

endmodule
