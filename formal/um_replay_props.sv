// Environment assumptions and end-to-end properties of the retry buffer and replay controller
module um_replay_props
  import um_pkg::*;
#(
    parameter int unsigned SEQ_BITS = 4,
    parameter int unsigned RETRY_FLITS = 4,
    parameter int unsigned FLIT_BEATS = 2,
    // Cycles a go-back may wait for its next replay start while the sequencer takes every
    // offer at once
    parameter int unsigned PROGRESS_BOUND = 3,
    // Property groups: window and order, replayed data, and progress
    parameter bit CHECK_CONTROL = 1'b1,
    parameter bit CHECK_DATA = 1'b1,
    parameter bit CHECK_PROGRESS = 1'b1,
    // Helper invariants of the inductions. A proof top that models the window in place of the
    // controller leaves out the controller's own.
    parameter bit CHECK_LEMMAS = 1'b1,
    parameter bit WINDOW_MODEL = 1'b0,
    // Data bits compared by the ghost. Every bit takes the same path through the buffer, so a
    // proof may compare a few bits of each half of the RAM word.
    parameter logic [BEAT_WIDTH-1:0] DATA_MASK = '1,
    localparam int unsigned BEAT_BITS = (FLIT_BEATS > 1) ? $clog2(FLIT_BEATS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Sequencer
    input logic                  write_valid,
    input logic                  write_first,
    input logic                  write_last,
    input logic [BEAT_WIDTH-1:0] write_data,
    input logic                  write_crc_valid,
    input logic [          63:0] write_crc,
    input logic [  SEQ_BITS-1:0] next_seq,
    input logic                  full,
    input logic                  replay_pending,
    input logic [  SEQ_BITS-1:0] replay_seq,
    input logic                  replay_start,
    input logic                  replay_beat_valid,
    input logic                  replay_beat_ready,
    input logic [BEAT_WIDTH-1:0] replay_beat_data,
    input logic                  replay_beat_last,
    input logic [           6:0] outstanding,

    // Receive checker and link manager
    input logic                    lc_valid,
    input lc_kind_e                lc_kind,
    input logic     [SEQ_BITS-1:0] lc_seq,
    input logic                    link_up,
    input logic     [SEQ_BITS-1:0] far_expected_seq,
    input logic                    retrain,
    input logic                    session_end,

    // Replay timer expiry, the one internal event the properties follow
    input logic timer_expired,

    // Sequence number whose flit the data ghost follows, taken while in reset
    input logic [SEQ_BITS-1:0] track_choice,

    // Controller and buffer state, for the lemmas
    input logic                 controller_goback_active,
    input logic [ SEQ_BITS-1:0] controller_goback_next,
    input logic [ SEQ_BITS-1:0] controller_goback_from,
    input logic                 controller_write_open,
    input logic                 controller_write_abandoned,
    input logic                 offer_valid,
    input logic [ SEQ_BITS-1:0] offer_seq,
    input logic                 offer_goback,
    input logic [          6:0] stored_count,
    input logic [ SEQ_BITS-1:0] freed,
    input logic                 stored_write,
    input logic [ SEQ_BITS-1:0] buffer_write_seq,
    input logic [BEAT_BITS-1:0] buffer_write_beat,
    input logic                 buffer_stream_active,
    input logic [BEAT_BITS-1:0] buffer_stream_beat
);

  localparam logic [BEAT_BITS-1:0] LAST_BEAT = BEAT_BITS'(FLIT_BEATS - 1);
  localparam int unsigned CRC_LOW = (CRC_BYTE % BEAT_BYTES) * 8;
  localparam logic [SEQ_BITS-1:0] DEPTH = SEQ_BITS'(RETRY_FLITS);

  // Window as seen at the ports
  logic [SEQ_BITS-1:0] window;
  logic [SEQ_BITS-1:0] oldest;

  assign window = SEQ_BITS'(outstanding);
  assign oldest = next_seq - window;

  // Link control as decoded from the specification
  logic lc_ack_frees;
  logic lc_goback_in_window;
  logic far_in_window;
  logic commands;

  assign lc_ack_frees = lc_valid && lc_kind == LC_ACK && (lc_seq - oldest) < window;
  assign lc_goback_in_window = lc_valid && lc_kind == LC_GOBACK && (lc_seq - oldest) < window;
  assign far_in_window = (far_expected_seq - oldest) <= window;
  assign commands = link_up || retrain || session_end;

  // Sequencer framing
  logic [BEAT_BITS-1:0] write_beat;
  logic                 write_open;
  logic                 write_abandoned;
  logic                 stream_active;
  logic [BEAT_BITS-1:0] stream_beat;
  logic                 beat_take;
  logic                 stream_ends;
  logic                 flit_boundary;

  assign beat_take = replay_beat_valid && replay_beat_ready;
  assign stream_ends = stream_active && beat_take && stream_beat == LAST_BEAT;
  assign flit_boundary = !stream_active || stream_ends;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_beat      <= '0;
      write_open      <= 1'b0;
      write_abandoned <= 1'b0;
    end else begin
      if (write_valid) begin
        write_beat <= write_last ? '0 : write_beat + 1'b1;
        write_open <= !write_last;
      end
      if (write_valid && write_last) begin
        write_abandoned <= 1'b0;
      end else if (session_end && (write_open || (write_valid && write_first))) begin
        write_abandoned <= 1'b1;
      end
    end
  end

  // Previous cycle's frees and window
  logic                prior_valid;
  logic [SEQ_BITS-1:0] prior_oldest;
  logic [SEQ_BITS-1:0] prior_next;
  logic                prior_ack;
  logic                prior_goback;
  logic                prior_link_up;
  logic                prior_session_end;
  logic                prior_write_last;
  logic [SEQ_BITS-1:0] prior_lc_seq;
  logic [SEQ_BITS-1:0] prior_far;
  logic                prior_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prior_valid       <= 1'b0;
      prior_oldest      <= '0;
      prior_next        <= '0;
      prior_ack         <= 1'b0;
      prior_goback      <= 1'b0;
      prior_link_up     <= 1'b0;
      prior_session_end <= 1'b0;
      prior_write_last  <= 1'b0;
      prior_lc_seq      <= '0;
      prior_far         <= '0;
      prior_start       <= 1'b0;
    end else begin
      prior_valid       <= 1'b1;
      prior_oldest      <= oldest;
      prior_next        <= next_seq;
      prior_ack         <= lc_ack_frees;
      prior_goback      <= lc_goback_in_window;
      prior_link_up     <= link_up && far_in_window;
      prior_session_end <= session_end;
      prior_write_last  <= write_valid && write_last && !write_abandoned;
      prior_lc_seq      <= lc_seq;
      prior_far         <= far_expected_seq;
      prior_start       <= replay_start;
    end
  end

  // Replay stream as the sequencer counts it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_active <= 1'b0;
      stream_beat   <= '0;
    end else begin
      if (replay_start) begin
        stream_active <= 1'b1;
        stream_beat   <= '0;
      end else if (stream_ends) begin
        stream_active <= 1'b0;
        stream_beat   <= '0;
      end else if (stream_active && beat_take) begin
        stream_beat <= stream_beat + 1'b1;
      end
    end
  end

  // Data ghost: the beats of the last complete write of one sequence number, with the CRC that
  // follows its last beat in the CRC field of that beat
  logic [  SEQ_BITS-1:0] track_seq;
  logic                  track_writing;
  logic                  track_complete;
  logic [BEAT_WIDTH-1:0] track_data      [FLIT_BEATS];
  logic                  track_streamed;
  logic [BEAT_WIDTH-1:0] stream_expect   [FLIT_BEATS];
  logic                  track_crc_due;
  logic                  track_crc_lands;
  logic                  stream_crc_due;

  // The CRC belongs to the flit written last, and a stream started before it lands takes it too
  assign track_crc_lands = write_crc_valid && track_crc_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_crc_due  <= 1'b0;
      stream_crc_due <= 1'b0;
    end else begin
      if (write_valid && write_last) begin
        track_crc_due <= track_writing || (write_first && next_seq == track_seq);
      end else if (write_crc_valid) begin
        track_crc_due <= 1'b0;
      end
      if (replay_start) begin
        stream_crc_due <= replay_seq == track_seq && track_complete && track_crc_due
            && !track_crc_lands;
      end else if (write_crc_valid) begin
        stream_crc_due <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_seq      <= track_choice;
      track_writing  <= 1'b0;
      track_complete <= 1'b0;
    end else if (write_valid) begin
      if (write_first) begin
        track_writing <= next_seq == track_seq && !write_last;
        if (next_seq == track_seq) begin
          track_complete <= 1'b0;
        end
      end else if (write_last) begin
        track_writing <= 1'b0;
      end
      if (write_last && (track_writing || (write_first && next_seq == track_seq))) begin
        track_complete <= !write_abandoned && !session_end;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid && (track_writing || (write_first && next_seq == track_seq))) begin
      track_data[write_first?'0 : write_beat] <= write_data;
    end
    if (track_crc_lands) begin
      track_data[LAST_BEAT][CRC_LOW+:64] <= write_crc;
    end
  end

  // A started replay of the followed flit keeps its own copy, because the number may be
  // written again while the stream still holds beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_streamed <= 1'b0;
    end else if (replay_start) begin
      track_streamed <= replay_seq == track_seq && track_complete;
    end else if (stream_ends) begin
      track_streamed <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (replay_start) begin
      stream_expect <= track_data;
    end
    if (track_crc_lands && (replay_start || stream_crc_due)) begin
      stream_expect[LAST_BEAT][CRC_LOW+:64] <= write_crc;
    end
  end

  // Go-back ghost, from the transmitter rules of the specification
  logic                goback_active;
  logic [SEQ_BITS-1:0] goback_next;
  logic [SEQ_BITS-1:0] goback_from;
  logic                goback_nak;
  logic                goback_begins;
  logic [SEQ_BITS-1:0] goback_begin_seq;
  logic [SEQ_BITS-1:0] goback_advanced;
  logic                goback_overtaken;
  logic                link_up_starts;
  logic [SEQ_BITS-1:0] link_up_from;

  always_comb begin
    goback_nak = lc_goback_in_window && !commands && !(goback_active && lc_seq == goback_from);
    link_up_from = far_in_window ? far_expected_seq : oldest;
    link_up_starts = link_up && !retrain && !session_end;
    goback_begins = 1'b0;
    goback_begin_seq = oldest;
    if (link_up_starts) begin
      goback_begins = link_up_from != next_seq;
      goback_begin_seq = link_up_from;
    end else if (goback_nak) begin
      goback_begins = 1'b1;
      goback_begin_seq = lc_seq;
    end else if (timer_expired) begin
      goback_begins = 1'b1;
    end
    goback_advanced  = (replay_start && goback_active) ? goback_next + 1'b1 : goback_next;
    goback_overtaken = 1'b0;
    if (lc_ack_frees && !commands && (goback_advanced - oldest) <= (lc_seq - oldest)) begin
      goback_advanced  = lc_seq + 1'b1;
      goback_overtaken = goback_active;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      goback_active <= 1'b0;
      goback_next   <= '0;
      goback_from   <= '0;
    end else if (session_end || retrain) begin
      goback_active <= 1'b0;
    end else if (goback_begins) begin
      goback_active <= 1'b1;
      goback_next   <= goback_begin_seq;
      goback_from   <= goback_begin_seq;
    end else if (link_up_starts) begin
      goback_active <= 1'b0;
    end else begin
      goback_next <= goback_advanced;
      if (goback_advanced == next_seq) begin
        goback_active <= 1'b0;
      end
    end
  end

  // Cycles a go-back has waited for its next start while the sequencer took every offer at
  // a flit boundary and was ready for every replay beat. An ACK that frees the go-back's next
  // flit also restarts the count. The retry buffer shows the new offer only once it has read
  // its first word, so ACKs a few cycles apart could otherwise hold the start back for as long
  // as they keep coming.
  logic       declined;
  logic [7:0] goback_wait;

  assign declined = (replay_pending && flit_boundary && !replay_start)
      || (stream_active && !replay_beat_ready);

  always_ff @(posedge clk) begin
    if (!rst_n || !goback_active || replay_start || goback_begins || commands || declined
        || goback_overtaken) begin
      goback_wait <= '0;
    end else if (goback_wait != '1) begin
      goback_wait <= goback_wait + 1'b1;
    end
  end

  // Combined conditions, shared by the proof and the simulation twins
  logic free_allowed;
  logic next_allowed;

  assign free_allowed = oldest == prior_oldest
      || (prior_ack && oldest == prior_lc_seq + 1'b1)
      || (prior_goback && oldest == prior_lc_seq)
      || (prior_link_up && oldest == prior_far)
      || (prior_session_end && oldest == '0);
  assign next_allowed = next_seq
      == (prior_session_end ? '0 : prior_next + SEQ_BITS'(prior_write_last));

  logic data_matches;

  assign data_matches = ((replay_beat_data ^ stream_expect[stream_beat]) & DATA_MASK) == '0;

  // Helper invariants
  // The window never passes the depth, and a flit being written fits in it unless a session end
  // has abandoned it and emptied the window. The writer, the stream, the go-back, the offer and
  // the lagging count of held flits agree with their ghosts.
  logic window_settled;
  logic writer_agrees;
  logic stream_agrees;
  logic goback_agrees;
  logic offer_agrees;
  logic stored_agrees;

  assign window_settled = window <= DEPTH
      && (!write_open || write_abandoned || window < DEPTH)
      && (!write_abandoned || (next_seq == '0 && window == '0));
  assign writer_agrees = controller_write_open == write_open
      && controller_write_abandoned == write_abandoned && (write_open || !write_abandoned)
      && write_open == (write_beat != '0) && buffer_write_beat == write_beat
      && (!write_open || write_abandoned || buffer_write_seq == next_seq);
  assign stream_agrees = buffer_stream_active == stream_active && buffer_stream_beat == stream_beat;
  assign goback_agrees = controller_goback_active == goback_active && (!goback_active
      || (controller_goback_next == goback_next && controller_goback_from == goback_from));
  assign offer_agrees = !offer_valid || (offer_goback == goback_active
      && (offer_seq - oldest) < window && (!offer_goback || offer_seq == goback_next));
  assign stored_agrees = stored_count == 7'(SEQ_BITS'(window + freed - SEQ_BITS'(stored_write)));

`ifdef UM_FORMAL

  // Reset first, then the solver may reset again at any cycle
  logic formal_started = 1'b0;

  always_ff @(posedge clk) begin
    formal_started <= 1'b1;
  end

  always_comb begin
    if (!formal_started) begin
      assume (!rst_n);
    end
  end

  // Sequencer contract
  env_write_flags_qualified :
  assume property (@(posedge clk) !rst_n || write_valid || !(write_first || write_last));

  env_write_framing :
  assume property (@(posedge clk)
      !rst_n || !write_valid
      || (write_first == (write_beat == '0) && write_last == (write_beat == LAST_BEAT)));

  env_write_starts_when_not_full :
  assume property (@(posedge clk) !rst_n || !(write_valid && write_first) || !full);

  env_start_only_when_offered :
  assume property (@(posedge clk) !rst_n || !replay_start || replay_pending);

  env_start_at_flit_boundary :
  assume property (@(posedge clk) !rst_n || !replay_start || flit_boundary);

  if (CHECK_PROGRESS) begin : g_progress
    goback_start_within_bound :
    assert property (@(posedge clk) !rst_n || goback_wait <= 8'(PROGRESS_BOUND));
  end

  if (CHECK_CONTROL) begin : g_control
    // Window and freeing
    free_only_by_ack_goback_or_link_up :
    assert property (@(posedge clk) !rst_n || !prior_valid || free_allowed);

    next_only_by_written_flit :
    assert property (@(posedge clk) !rst_n || !prior_valid || next_allowed);

    // Replay offer and stream
    start_inside_window :
    assert property (@(posedge clk) !rst_n || !replay_start || (replay_seq - oldest) < window);

    first_beat_after_start :
    assert property (@(posedge clk) !rst_n || !prior_valid || !prior_start || replay_beat_valid);

    beats_only_in_stream :
    assert property (@(posedge clk) !rst_n || !replay_beat_valid || stream_active);

    last_on_final_beat :
    assert property (@(posedge clk)
        !rst_n || !replay_beat_valid || replay_beat_last == (stream_beat == LAST_BEAT));

    // Go-back order
    goback_start_in_order :
    assert property (@(posedge clk)
        !rst_n || !(replay_start && goback_active) || replay_seq == goback_next);

    goback_next_inside_window :
    assert property (@(posedge clk) !rst_n || !goback_active || (goback_next - oldest) < window);

    goback_holds_new_flits :
    assert property (@(posedge clk) !rst_n || !goback_active || replay_pending || full);
  end

  if (CHECK_DATA) begin : g_data
    replay_data_as_written :
    assert property (@(posedge clk)
        !rst_n || !(replay_beat_valid && track_streamed) || data_matches);
  end

  if (CHECK_LEMMAS) begin : g_lemmas
    lemma_window_settled :
    assert property (@(posedge clk) !rst_n || window_settled);

    lemma_writer_agrees :
    assert property (@(posedge clk) !rst_n || writer_agrees);

    lemma_stream_agrees :
    assert property (@(posedge clk) !rst_n || stream_agrees);
  end

  if (CHECK_LEMMAS && !WINDOW_MODEL) begin : g_controller_lemmas
    lemma_goback_agrees :
    assert property (@(posedge clk) !rst_n || goback_agrees);

    lemma_offer_agrees :
    assert property (@(posedge clk) !rst_n || offer_agrees);

    lemma_stored_agrees :
    assert property (@(posedge clk) !rst_n || stored_agrees);
  end

  // Reachability of the checks, so that the assumptions cannot make them vacuous
  cover_goback_start :
  cover property (@(posedge clk) rst_n && replay_start && goback_active && goback_next != oldest);

  cover_data_compared :
  cover property (@(posedge clk)
      rst_n && replay_beat_valid && track_streamed && stream_beat == LAST_BEAT);

  cover_wait_at_bound :
  cover property (@(posedge clk) rst_n && goback_wait == 8'(PROGRESS_BOUND));

  cover_link_up_goback :
  cover property (@(posedge clk) rst_n && link_up && goback_begins);

  cover_ack_during_goback :
  cover property (@(posedge clk) rst_n && goback_active && lc_ack_frees && !commands);

`else

  // Twins start with the first reset
  // The proof needs no such flag, because formal_started already holds rst_n low in the first
  // step and k-induction would see the flag as one more free register.
  // reset_seen starts from its declared zero, which --x-initial unique leaves alone, because
  // the simulator can clock the design at time zero before the testbench drives rst_n.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen;

  // A run without a reset has checked nothing
  final begin
    if (!reset_seen) begin
      $error("no reset seen, so no check ran");
    end
  end

  // Simulation twins. The assumptions are checked as assertions on the testbench.
  env_write_flags_qualified :
  assert property (@(posedge clk) disable iff (!checking) write_first || write_last |-> write_valid);

  env_write_framing :
  assert property (@(posedge clk) disable iff (!checking)
      write_valid |-> write_first == (write_beat == '0) && write_last == (write_beat == LAST_BEAT));

  env_write_starts_when_not_full :
  assert property (@(posedge clk) disable iff (!checking) write_valid && write_first |-> !full);

  env_start_only_when_offered :
  assert property (@(posedge clk) disable iff (!checking) replay_start |-> replay_pending);

  env_start_at_flit_boundary :
  assert property (@(posedge clk) disable iff (!checking) replay_start |-> flit_boundary);

  if (CHECK_PROGRESS) begin : g_progress
    goback_start_within_bound :
    assert property (@(posedge clk) disable iff (!checking)
        goback_active && !replay_start && !goback_begins && !commands && !declined
        && !goback_overtaken [* PROGRESS_BOUND + 1] |-> 1'b0);
  end

  if (CHECK_CONTROL) begin : g_control
    free_only_by_ack_goback_or_link_up :
    assert property (@(posedge clk) disable iff (!checking)
        prior_valid && oldest != prior_oldest |-> free_allowed);

    next_only_by_written_flit :
    assert property (@(posedge clk) disable iff (!checking) prior_valid |-> next_allowed);

    start_inside_window :
    assert property (@(posedge clk) disable iff (!checking)
        replay_start |-> (replay_seq - oldest) < window);

    first_beat_after_start :
    assert property (@(posedge clk) disable iff (!checking) replay_start |=> replay_beat_valid);

    beats_only_in_stream :
    assert property (@(posedge clk) disable iff (!checking) replay_beat_valid |-> stream_active);

    last_on_final_beat :
    assert property (@(posedge clk) disable iff (!checking)
        replay_beat_valid |-> replay_beat_last == (stream_beat == LAST_BEAT));

    goback_start_in_order :
    assert property (@(posedge clk) disable iff (!checking)
        replay_start && goback_active |-> replay_seq == goback_next);

    goback_next_inside_window :
    assert property (@(posedge clk) disable iff (!checking)
        goback_active |-> (goback_next - oldest) < window);

    goback_holds_new_flits :
    assert property (@(posedge clk) disable iff (!checking)
        goback_active |-> replay_pending || full);
  end

  if (CHECK_DATA) begin : g_data
    replay_data_as_written :
    assert property (@(posedge clk) disable iff (!checking)
        replay_beat_valid && track_streamed |-> data_matches);
  end

  if (CHECK_LEMMAS) begin : g_lemmas
    lemma_window_settled :
    assert property (@(posedge clk) disable iff (!checking) window_settled);

    lemma_writer_agrees :
    assert property (@(posedge clk) disable iff (!checking) writer_agrees);

    lemma_stream_agrees :
    assert property (@(posedge clk) disable iff (!checking) stream_agrees);
  end

  if (CHECK_LEMMAS && !WINDOW_MODEL) begin : g_controller_lemmas
    lemma_goback_agrees :
    assert property (@(posedge clk) disable iff (!checking) goback_agrees);

    lemma_offer_agrees :
    assert property (@(posedge clk) disable iff (!checking) offer_agrees);

    lemma_stored_agrees :
    assert property (@(posedge clk) disable iff (!checking) stored_agrees);
  end

`endif

endmodule
