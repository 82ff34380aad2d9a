// Receiver rules: judges each flit and keeps E, H, the held numbers, the bad-flit run, the
// go-back flags and the NAK retry timer. The decoder's result is registered in V0, and V1
// combines the fixed CRC with the header against the state and writes the state at its end.
// Results come at least eight cycles apart, so V1 never meets a write of its own that is
// still in flight and needs no forwarding.
module um_rx_verdict
  import um_pkg::*;
  import um_rx_check_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Decoder result and the fixed CRC a cycle later
    input logic                                               result_valid,
    input logic                                               result_uncorrectable,
    input logic       [                   NUM_LANES-1:0][1:0] result_lane_corrected,
    input logic       [HEADER_BYTES+LINK_CTRL_BYTES-1:0][7:0] result_header,
    input directory_t                                         result_directory,
    input logic                                               crc_match,

    // Link and configuration
    input link_state_e                 state,
    input logic                        rx_enable,
    input logic                        retrain,
    input logic                        session_end,
    input logic        [         15:0] nak_retry_timeout,
    input logic        [SEQ_WIDTH-1:0] release_seq,

    // NAK marks and link control
    input  window_t marked,
    input  logic    expected_nak_aged,
    input  logic    goback_taken,
    output window_t nak_mask,
    output window_t drop_mask,
    output window_t hold_unqueue_mask,
    output logic    goback_pending,

    // State and verdicts
    output logic            [SEQ_WIDTH-1:0] expected_seq,
    output logic            [SEQ_WIDTH-1:0] highest_seq,
    output window_t                         held,
    output verdict_report_t                 report,
    output received_lc_t                    received_lc,
    output disposition_t                    disposition
);

  localparam logic [SEQ_WIDTH-1:0] WINDOW_SEQ = SEQ_WIDTH'(WINDOW);
  localparam logic [BAD_RUN_WIDTH-1:0] BAD_RUN_MAX = BAD_RUN_WIDTH'(WINDOW);

  // V0 registers
  flit_header_t                                  result_flit;
  v0_flags_t                                     v0_flags_next;
  v0_flags_t                                     v0_flags;
  v0_control_t                                   v0_control_next;
  v0_control_t                                   v0_control;
  logic                                          v0_uncorrectable;
  logic            [         NUM_LANES-1:0][1:0] v0_lane_corrected;
  logic            [         SEQ_WIDTH-1:0]      v0_seq;
  logic            [RECORD_COUNT_WIDTH-1:0]      v0_record_count;
  directory_t                                    v0_directory;

  // Receiver state
  logic            [         SEQ_WIDTH-1:0]      expected_next;
  logic            [         SEQ_WIDTH-1:0]      highest_next;
  window_t                                       held_next;
  logic            [     BAD_RUN_WIDTH-1:0]      bad_run;
  logic            [     BAD_RUN_WIDTH-1:0]      bad_run_next;
  logic            [     BAD_RUN_WIDTH-1:0]      bad_run_step;
  logic                                          goback_pending_next;
  logic                                          goback_sent;
  logic                                          goback_sent_next;
  logic                                          goback_raised;
  logic            [                  15:0]      nak_timer;
  logic            [                  15:0]      nak_timer_limit;
  logic                                          nak_timer_running;
  logic                                          nak_timer_fire;
  logic                                          expected_missing;

  // V1 decode
  logic                                          judge;
  flit_header_t                                  header;
  link_ctrl_t                                    link_ctrl;
  logic                                          crc_passed;
  logic            [         NUM_LANES-1:0]      lanes_corrected;
  logic                                          bad;
  logic            [         SEQ_WIDTH-1:0]      from_expected;
  logic            [         SEQ_WIDTH-1:0]      from_release;
  logic            [         SEQ_WIDTH-1:0]      from_highest;
  logic                                          at_or_after_expected;
  logic                                          beyond_hold;
  slot_t                                         seq_slot;
  slot_t                                         expected_slot;
  slot_t                                         highest_slot;
  length_t                                       advance;
  logic            [         SEQ_WIDTH-1:0]      candidate;
  logic                                          expected_advances;
  verdict_report_t                               report_next;
  received_lc_t                                  received_lc_next;
  disposition_t                                  disposition_next;

  // V0, with the flags, flit type and link control in vote registers below
  assign result_flit = flit_header_t'({result_header[1], result_header[0]});
  assign v0_flags_next.valid = result_valid;
  assign v0_flags_next.judge = rx_enable && !retrain && !session_end;
  assign v0_flags_next.up = state == LINK_UP;
  assign v0_control_next = '{flit_type: result_flit.flit_type, link_ctrl: result_header[5:2]};

  always_ff @(posedge clk) begin
    if (result_valid) begin
      v0_uncorrectable  <= result_uncorrectable;
      v0_lane_corrected <= result_lane_corrected;
      v0_seq            <= result_flit.seq;
      v0_record_count   <= result_flit.record_count;
      v0_directory      <= result_directory;
    end
  end

  // V1 decode
  assign judge = v0_flags.valid && v0_flags.judge && !retrain && !session_end;
  assign header = '{record_count: v0_record_count, flit_type: v0_control.flit_type, seq: v0_seq};
  assign link_ctrl = v0_control.link_ctrl;
  assign crc_passed = !v0_uncorrectable && crc_match;
  assign bad = !crc_passed || header.flit_type == FLIT_RESERVED;

  // Lanes with a corrected byte, charged when the flit is rejected
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lanes_corrected[lane] = v0_lane_corrected[lane] != '0;
    end
  end

  assign from_expected = header.seq - expected_seq;
  assign from_release = header.seq - release_seq;
  assign from_highest = header.seq - highest_seq;
  assign at_or_after_expected = !from_expected[SEQ_WIDTH-1];
  assign beyond_hold = from_release >= WINDOW_SEQ;
  assign seq_slot = slot_t'(header.seq);
  assign expected_slot = slot_t'(expected_seq);
  assign highest_slot = slot_t'(highest_seq);

  // E moves over the flit and every held flit behind it
  assign advance = length_t'(first_set_from(~held, expected_slot + 1'b1)) + 1'b1;

  // Bad-flit rule: the k-th bad flit in a row names H + k - 1
  assign bad_run_step = (bad_run == BAD_RUN_MAX) ? bad_run : bad_run + 1'b1;
  assign candidate = highest_seq + SEQ_WIDTH'(bad_run_step) - 1'b1;

  // NAK retry timer; a time-out of zero counts as one
  assign expected_missing = expected_seq != highest_seq || marked[expected_slot];
  assign nak_timer_running = state == LINK_UP && expected_missing;
  assign nak_timer_fire = nak_timer_running && nak_timer >= nak_timer_limit - 1'b1;

  // A go-back NAK always names E, and the sent flag rises only when one is raised
  assign goback_raised = goback_sent_next && !goback_sent;

  always_comb begin
    expected_next = expected_seq;
    highest_next = highest_seq;
    held_next = held;
    bad_run_next = bad_run;
    goback_pending_next = goback_pending && !goback_taken;
    goback_sent_next = goback_sent;
    nak_mask = '0;
    drop_mask = '0;
    hold_unqueue_mask = '0;
    expected_advances = 1'b0;
    report_next = '0;
    received_lc_next = '0;
    disposition_next = '{
        valid: v0_flags.valid,
        write: 1'b0,
        seq: header.seq,
        record_count: header.record_count,
        directory: v0_directory
    };

    if (session_end) begin
      expected_next = '0;
      highest_next = '0;
      held_next = '0;
      bad_run_next = '0;
      goback_pending_next = 1'b0;
      goback_sent_next = 1'b0;
      drop_mask = '1;
    end else if (retrain) begin
      highest_next = expected_seq;
      held_next = '0;
      bad_run_next = '0;
      goback_pending_next = 1'b0;
      goback_sent_next = 1'b0;
      drop_mask = '1;
    end else if (judge) begin
      report_next.corrected_valid = crc_passed;
      report_next.lane_corrected  = crc_passed ? v0_lane_corrected : '0;
      if (bad) begin
        report_next.bad_flit = 1'b1;
        report_next.uncorrectable = v0_uncorrectable;
        report_next.crc_error = !v0_uncorrectable && !crc_match;
        report_next.lane_uncorrectable = crc_passed ? '0 : lanes_corrected;
        report_next.protocol_error = crc_passed;
        // Bad flits take part in the rules only once the link is up
        if (v0_flags.up) begin
          bad_run_next = bad_run_step;
          if (expected_nak_aged) begin
            nak_mask = slot_bit(expected_slot);
          end else if (!marked[slot_t'(candidate)] && (candidate - release_seq) < WINDOW_SEQ) begin
            nak_mask = slot_bit(slot_t'(candidate));
          end
        end
      end else if (header.flit_type == FLIT_CONTROL) begin
        report_next.good_control = 1'b1;
      end else begin
        report_next.good_traffic = 1'b1;
        received_lc_next.valid = 1'b1;
        received_lc_next.link_ctrl = link_ctrl;
        bad_run_next = '0;
        if (header.flit_type == FLIT_PAYLOAD) begin
          if (at_or_after_expected && beyond_hold) begin
            // Overflow
            report_next.hold_overflow = 1'b1;
            if (!goback_sent) begin
              goback_pending_next = 1'b1;
              goback_sent_next = 1'b1;
            end
          end else if (from_expected == '0) begin
            // In order
            report_next.received = 1'b1;
            disposition_next.write = 1'b1;
            expected_advances = 1'b1;
            expected_next = expected_seq + SEQ_WIDTH'(advance);
            drop_mask = window_range(expected_slot, advance);
            held_next = held & ~drop_mask;
            if ((highest_seq - expected_seq) < SEQ_WIDTH'(advance)) begin
              highest_next = expected_next;
            end
            goback_pending_next = 1'b0;
            goback_sent_next = 1'b0;
          end else if (at_or_after_expected && !held[seq_slot]) begin
            // Behind a gap
            report_next.received = 1'b1;
            disposition_next.write = 1'b1;
            held_next[seq_slot] = 1'b1;
            hold_unqueue_mask = slot_bit(seq_slot);
            if (!from_highest[SEQ_WIDTH-1]) begin
              nak_mask = window_range(highest_slot, length_t'(from_highest)) & ~marked;
              highest_next = header.seq + 1'b1;
            end
          end else begin
            report_next.duplicate = 1'b1;
          end
        end else begin
          // Idle announcing the next number
          if (from_release > WINDOW_SEQ) begin
            if (!goback_sent) begin
              goback_pending_next = 1'b1;
              goback_sent_next = 1'b1;
            end
          end else begin
            if (from_highest != '0 && !from_highest[SEQ_WIDTH-1]) begin
              nak_mask = window_range(highest_slot, length_t'(from_highest)) & ~marked;
              highest_next = header.seq;
            end
            // Numbers at or after the announced one were never sent
            drop_mask = at_or_after_expected ?
                window_range(seq_slot, length_t'(WINDOW_SEQ - from_expected)) : '1;
          end
        end
      end
    end else if (nak_timer_fire) begin
      nak_mask = slot_bit(expected_slot);
    end
  end

  // State
  // E is voted, because the ACK offered to the sequencer is E - 1, and a flipped E would be
  // acknowledged in the next flit before the receive state check could fail the link
  um_vote_reg #(
      .WIDTH(SEQ_WIDTH)
  ) u_expected (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (expected_next),
      .q   (expected_seq)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      highest_seq    <= '0;
      held           <= '0;
      bad_run        <= '0;
      goback_pending <= 1'b0;
      goback_sent    <= 1'b0;
    end else begin
      highest_seq    <= highest_next;
      held           <= held_next;
      bad_run        <= bad_run_next;
      goback_pending <= goback_pending_next;
      goback_sent    <= goback_sent_next;
    end
  end

  assign nak_timer_limit = (nak_retry_timeout == '0) ? 16'd1 : nak_retry_timeout;

  always_ff @(posedge clk) begin
    if (!rst_n || retrain || session_end || !nak_timer_running || expected_advances ||
        nak_mask[expected_slot] || goback_raised) begin
      nak_timer <= '0;
    end else if (!nak_timer_fire) begin
      nak_timer <= nak_timer + 1'b1;
    end
  end

  // Verdict outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report <= '0;
      disposition.valid <= 1'b0;
      disposition.write <= 1'b0;
    end else begin
      report <= report_next;
      disposition.valid <= disposition_next.valid;
      disposition.write <= disposition_next.write;
    end
  end

  always_ff @(posedge clk) begin
    if (v0_flags.valid) begin
      disposition.seq <= disposition_next.seq;
      disposition.record_count <= disposition_next.record_count;
      disposition.directory <= disposition_next.directory;
    end
  end

  // The link control of a good flit is voted from V0 to the replay controller and credit
  // manager, because an upset there would be acted on with a good CRC behind it. A NAK is an
  // event, and the report's valid is shared by the credits, so parity with a dropped report
  // would lose NAKs. The flags and flit type decide whether the link control is used at all.
  um_vote_reg #(
      .WIDTH($bits(v0_flags_t))
  ) u_v0_flags (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (v0_flags_next),
      .q   (v0_flags)
  );

  um_vote_reg #(
      .WIDTH($bits(v0_control_t))
  ) u_v0_control (
      .clk,
      .rst_n,
      .load(result_valid),
      .d   (v0_control_next),
      .q   (v0_control)
  );

  um_vote_reg #(
      .WIDTH($bits(received_lc_t))
  ) u_received_lc (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (received_lc_next),
      .q   (received_lc)
  );

endmodule
