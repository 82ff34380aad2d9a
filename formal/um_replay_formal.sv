// Proof top for the retry buffer and replay controller, flat ports left free for the solver
module um_replay_formal
  import um_pkg::*;
#(
    parameter int unsigned SEQ_BITS = 4,
    parameter int unsigned RETRY_FLITS = 4,
    parameter int unsigned FLIT_BEATS = 2,
    parameter int unsigned PROGRESS_BOUND = 3,
    parameter bit CHECK_CONTROL = 1'b1,
    parameter bit CHECK_DATA = 1'b1,
    parameter bit CHECK_PROGRESS = 1'b1,
    parameter bit CHECK_LEMMAS = 1'b1,
    parameter logic [BEAT_WIDTH-1:0] DATA_MASK = '1,
    // The CRC must come before the next flit's last beat, so within a cycle at 2 beats per flit.
    // The sequencer sends it three cycles after the last beat.
    parameter int unsigned CRC_DELAY = 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          write_valid,
    input  logic                          write_first,
    input  logic                          write_last,
    input  logic         [BEAT_WIDTH-1:0] write_data,
    input  logic         [          63:0] write_crc,
    input  logic                          replay_start,
    input  logic                          replay_beat_ready,
    input  logic                          lc_valid,
    input  lc_kind_e                      lc_kind,
    input  logic         [  SEQ_BITS-1:0] lc_seq,
    input  link_state_e                   link_state,
    input  link_width_e                   tx_width,
    input  logic                          link_up,
    input  logic         [  SEQ_BITS-1:0] far_expected_seq,
    input  logic                          retrain,
    input  logic                          session_end,
    input  logic         [          15:0] replay_timeout,
    input  logic         [           9:0] round_trip,
    input  logic         [           3:0] escalation_limit,
    input  logic         [  SEQ_BITS-1:0] track_choice,
    output logic         [ SEQ_WIDTH-1:0] next_seq,
    output logic                          full,
    output logic                          replay_pending,
    output logic         [ SEQ_WIDTH-1:0] replay_seq,
    output logic                          replay_beat_valid,
    output logic         [BEAT_WIDTH-1:0] replay_beat_data,
    output logic                          replay_beat_last,
    output logic                          escalate,
    output logic         [           6:0] outstanding,
    output um_events_t                    events,
    output fatal_cause_t                  fatal
);

  um_retry_if retry ();
  um_rx_lc_if rx_lc ();
  um_alarm_if alarm ();
  um_link_status_if link ();
  um_config_t config_regs;

  // Sequencer
  assign retry.write_valid = write_valid;
  assign retry.write_first = write_first;
  assign retry.write_last  = write_last;
  assign retry.write_data  = write_data;
  assign retry.write_crc   = write_crc;

  // CRC of every written flit, CRC_DELAY cycles after its last beat
  logic [CRC_DELAY-1:0] crc_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_due <= '0;
    end else begin
      crc_due <= CRC_DELAY'({crc_due, write_valid & write_last});
    end
  end

  assign retry.write_crc_valid = crc_due[CRC_DELAY-1];
  assign retry.replay_start = replay_start;
  assign retry.replay_beat_ready = replay_beat_ready;
  assign next_seq = retry.next_seq;
  assign full = retry.full;
  assign replay_pending = retry.replay_pending;
  assign replay_seq = retry.replay_seq;
  assign replay_beat_valid = retry.replay_beat_valid;
  assign replay_beat_data = retry.replay_beat_data;
  assign replay_beat_last = retry.replay_beat_last;

  // Receive checker, link manager and registers. Numbers above SEQ_BITS are zero, as the
  // unit ignores them.
  always_comb begin
    rx_lc.valid = lc_valid;
    rx_lc.link_ctrl = '0;
    rx_lc.link_ctrl.kind = lc_kind;
    rx_lc.link_ctrl.seq = SEQ_WIDTH'(lc_seq);

    link.state = link_state;
    link.tx_mode = TX_MODE_FLITS;
    link.tx_lanes = '0;
    link.tx_lanes.width = tx_width;
    link.rx_lanes = '0;
    link.tx_lane_enable = '0;
    link.local_param = '0;
    link.rx_enable = 1'b1;
    link.accept_messages = 1'b1;
    link.link_up = link_up;
    link.far_expected_seq = SEQ_WIDTH'(far_expected_seq);
    link.retrain = retrain;
    link.session_end = session_end;

    config_regs = '0;
    config_regs.replay_timeout = replay_timeout;
    config_regs.round_trip_x4 = round_trip;
    config_regs.round_trip_x2 = round_trip;
    config_regs.round_trip_x1 = round_trip;
    config_regs.escalation_limit = escalation_limit;
  end

  assign alarm.fatal = '0;
  assign escalate = alarm.escalate;

  um_replay #(
      .SEQ_BITS(SEQ_BITS),
      .RETRY_FLITS(RETRY_FLITS),
      .FLIT_BEATS(FLIT_BEATS)
  ) u_dut (
      .clk,
      .rst_n,
      .retry,
      .rx_lc,
      .alarm,
      .link,
      .config_regs,
      .events,
      .outstanding,
      .fatal
  );

  um_replay_props #(
      .SEQ_BITS(SEQ_BITS),
      .RETRY_FLITS(RETRY_FLITS),
      .FLIT_BEATS(FLIT_BEATS),
      .PROGRESS_BOUND(PROGRESS_BOUND),
      .CHECK_CONTROL(CHECK_CONTROL),
      .CHECK_DATA(CHECK_DATA),
      .CHECK_PROGRESS(CHECK_PROGRESS),
      .CHECK_LEMMAS(CHECK_LEMMAS),
      .DATA_MASK(DATA_MASK)
  ) u_props (
      .clk,
      .rst_n,
      .write_valid,
      .write_first,
      .write_last,
      .write_data,
      .write_crc_valid(retry.write_crc_valid),
      .write_crc,
      .next_seq(SEQ_BITS'(next_seq)),
      .full,
      .replay_pending,
      .replay_seq(SEQ_BITS'(replay_seq)),
      .replay_start,
      .replay_beat_valid,
      .replay_beat_ready,
      .replay_beat_data,
      .replay_beat_last,
      .outstanding,
      .lc_valid,
      .lc_kind,
      .lc_seq,
      .link_up,
      .far_expected_seq,
      .retrain,
      .session_end,
      .timer_expired(u_dut.u_controller.timer_expired),
      .track_choice,
      .controller_goback_active(u_dut.u_controller.goback_active),
      .controller_goback_next(u_dut.u_controller.goback_next),
      .controller_goback_from(u_dut.u_controller.goback_from),
      .controller_write_open(u_dut.u_controller.write_open),
      .controller_write_abandoned(u_dut.u_controller.write_abandoned),
      .offer_valid(u_dut.u_controller.offer_valid),
      .offer_seq(u_dut.u_controller.offer_seq),
      .offer_goback(u_dut.u_controller.offer_goback),
      .stored_count(u_dut.u_controller.stored_count),
      .freed(u_dut.u_controller.freed),
      .stored_write(u_dut.u_controller.stored_write),
      .buffer_write_seq(u_dut.u_buffer.write_seq),
      .buffer_write_beat(u_dut.u_buffer.write_beat),
      .buffer_stream_active(u_dut.u_buffer.stream_active),
      .buffer_stream_beat(u_dut.u_buffer.stream_beat)
  );

  // Where the followed flit's words are, for the induction of the replayed data
  if (CHECK_DATA && CHECK_LEMMAS) begin : g_data_lemmas
    um_retry_data_lemmas #(
        .SEQ_BITS(SEQ_BITS),
        .RETRY_FLITS(RETRY_FLITS),
        .FLIT_BEATS(FLIT_BEATS),
        .DATA_MASK(DATA_MASK)
    ) u_data_lemmas (
        .clk,
        .rst_n,
        .oldest_seq(u_dut.oldest_seq),
        .next_seq(u_dut.next_seq),
        .window_count(u_dut.window_count),
        .write_open(u_props.write_open),
        .track_seq(u_props.track_seq),
        .track_writing(u_props.track_writing),
        .track_complete(u_props.track_complete),
        .track_crc_due(u_props.track_crc_due),
        .track_streamed(u_props.track_streamed),
        .stream_crc_due(u_props.stream_crc_due),
        .track_data(u_props.track_data),
        .stream_expect(u_props.stream_expect),
        .write_seq(u_dut.u_buffer.write_seq),
        .even_beat(u_dut.u_buffer.even_beat),
        .tail_push(u_dut.u_buffer.tail_push),
        .tail_valid(u_dut.u_buffer.tail_valid),
        .tail_crc_in(u_dut.u_buffer.tail_crc_in),
        .tail_address(u_dut.u_buffer.tail_address),
        .tail_data(u_dut.u_buffer.tail_data),
        .memory(u_dut.u_buffer.u_ram.u_data.memory),
        .stored_data(u_dut.u_buffer.u_ram.stored_data),
        .ram_read_data(u_dut.u_buffer.ram_read_data),
        .ring_data(u_dut.u_buffer.ring_data),
        .ring_filled(u_dut.u_buffer.ring_filled),
        .ring_head(u_dut.u_buffer.ring_head),
        .stream_active(u_dut.u_buffer.stream_active),
        .stream_seq(u_dut.u_buffer.stream_seq),
        .stream_issued(u_dut.u_buffer.stream_issued),
        .prefetch_seq(u_dut.u_buffer.prefetch_seq),
        .prefetch_issued(u_dut.u_buffer.prefetch_issued),
        .issued_valid(u_dut.u_buffer.issued_valid),
        .issued_prefetch(u_dut.u_buffer.issued_prefetch),
        .arriving_valid(u_dut.u_buffer.arriving_valid),
        .arriving_prefetch(u_dut.u_buffer.arriving_prefetch)
    );
  end

`ifdef UM_FORMAL
  // No RAM upset
  // A word on the RAM's output has a zero syndrome in every group that holds a followed bit, as
  // it has in a store without upsets. The assumption sits in front of the read stage, where the
  // decode is one step from the RAM's output, and the correction itself is left to the unit
  // tests. Only the data proofs take it, so that the RAM stays out of the control proofs.
  if (CHECK_DATA) begin : g_clean_reads
    localparam int unsigned GROUP_WIDTH = 64;
    localparam int unsigned WORD_GROUPS = 2 * BEAT_WIDTH / GROUP_WIDTH;

    logic [WORD_GROUPS-1:0] followed_groups;

    always_comb begin
      for (int group = 0; group < WORD_GROUPS; group++) begin
        followed_groups[group] = |DATA_MASK[(group%(WORD_GROUPS/2))*GROUP_WIDTH+:GROUP_WIDTH];
      end
    end

    env_read_clean :
    assume property (@(posedge clk)
        !rst_n || !u_dut.u_buffer.issued_valid
        || ((u_dut.u_buffer.u_ram.decoded_single | u_dut.u_buffer.u_ram.decoded_double)
        & followed_groups) == '0);
  end
`endif

endmodule
