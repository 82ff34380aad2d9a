// Bound assertions of the transmit sequencer
module um_sequencer_checker
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Packer side
    input logic flit_valid,
    input logic flit_ready,
    input logic flit_last,

    // Retry buffer and replay controller
    input logic full,
    input logic write_valid,
    input logic write_first,
    input logic write_last,
    input logic write_crc_valid,
    input logic replay_pending,
    input logic replay_start,
    input logic replay_beat_valid,
    input logic replay_beat_ready,
    input logic replay_beat_last,

    // Link control
    input logic                             lc_taken,
    input lc_kind_e                         lc_kind,
    input logic             [SEQ_WIDTH-1:0] lc_seq,
    input credit_counters_t                 grant_counter,

    // Distributor side
    input logic                      beat_valid,
    input logic                      beat_ready,
    input logic                      beat_first,
    input logic                      beat_last,
    input logic     [BEAT_WIDTH-1:0] beat_data,
    input tx_mode_e                  tx_mode,
    input logic                      session_end,

    // Internal
    input logic                            entry_last,
    input logic                            buffer_write,
    input logic                            buffer_write_last,
    input logic       [BEAT_INDEX_WIDTH:0] buffer_count,
    input logic                            crc_ready,
    input logic       [               4:0] owed,
    input logic                            staged_valid,
    input logic                            parity_error,
    input um_events_t                      events,

    // Output buffer head, unregistered
    input logic       buffer_flush,
    input logic       head_first,
    input flit_type_e head_type
);

  localparam int unsigned LINK_CTRL_LOW = LINK_CTRL_BYTE * 8;
  localparam int unsigned LINK_CTRL_WIDTH = LINK_CTRL_BYTES * 8;
  localparam logic [BEAT_INDEX_WIDTH-1:0] LAST_BEAT = BEAT_INDEX_WIDTH'(BEATS_PER_FLIT - 1);

  logic                                beat_take;
  flit_header_t                        header;
  link_ctrl_t                          link_ctrl;
  link_ctrl_t                          link_ctrl_inputs;
  link_ctrl_t                          link_ctrl_before;
  logic         [      BEAT_WIDTH-1:0] data_without_link_ctrl;
  logic         [BEAT_INDEX_WIDTH-1:0] out_index;
  logic         [BEAT_INDEX_WIDTH-1:0] write_index;
  um_events_t                          other_events;
  logic                                head_mode_allows;
  logic                                head_offered;

  assign beat_take = beat_valid & beat_ready;
  assign header = beat_data[$bits(flit_header_t)-1:0];
  assign link_ctrl = beat_data[LINK_CTRL_LOW+:LINK_CTRL_WIDTH];
  assign link_ctrl_inputs = '{credit: grant_counter, seq: lc_seq, kind: lc_kind};

  always_ff @(posedge clk) begin
    link_ctrl_before <= link_ctrl_inputs;
  end

  always_comb begin
    data_without_link_ctrl = beat_data;
    data_without_link_ctrl[LINK_CTRL_LOW+:LINK_CTRL_WIDTH] = '0;
    other_events = events;
    other_events.flit_sent = 1'b0;
  end

  // Beat positions on beat_out and on the retry write port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_index   <= '0;
      write_index <= '0;
    end else begin
      if (beat_take) begin
        out_index <= out_index + 1'b1;
      end
      if (write_valid) begin
        write_index <= write_index + 1'b1;
      end
    end
  end

  // Checks start after a reset of two cycles
  /* verilator lint_off UNUSEDSIGNAL */
  logic reset_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic checking;

  um_reset_seen u_reset_seen (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen),
      .checking(checking)
  );

  // The registered offer and first flag against the buffer they are computed for
  assign head_mode_allows = (head_type == FLIT_CONTROL) ?
      (tx_mode inside {TX_MODE_CONTROL, TX_MODE_FLITS}) : (tx_mode == TX_MODE_FLITS);
  assign head_offered = !buffer_flush && buffer_count != '0
      && buffer_count <= (BEAT_INDEX_WIDTH + 1)'(BEATS_PER_FLIT) && (!head_first || head_mode_allows);

  offer_follows_buffer :
  assert property (@(posedge clk) disable iff (!checking) beat_valid == head_offered);

  first_follows_head :
  assert property (@(posedge clk) disable iff (!checking)
      buffer_count != '0 |-> beat_first == head_first);

  // Distributor handshake: no hole, stable beats, whole flits
  no_hole :
  assert property (@(posedge clk) disable iff (!checking) beat_ready |-> beat_valid);

  beat_stable :
  assert property (@(posedge clk) disable iff (!checking)
      beat_valid && !beat_ready && !beat_first |=>
      beat_valid && !beat_first && $stable(
      beat_last
  ) && $stable(
      beat_data
  ));

  // Beat 0 waits only while its mode allows it, and carries the live link control
  first_beat_stable :
  assert property (@(posedge clk) disable iff (!checking)
      beat_valid && !beat_ready && beat_first |=>
      (tx_mode != $past(
      tx_mode
  )) || (beat_valid && beat_first && $stable(
      data_without_link_ctrl
  )));

  flit_framing :
  assert property (@(posedge clk) disable iff (!checking)
      beat_take |-> (beat_first == (out_index == '0)) && (beat_last == (out_index == LAST_BEAT)));

  flit_mode :
  assert property (@(posedge clk) disable iff (!checking)
      beat_take && beat_first |->
      (header.flit_type == FLIT_CONTROL) ? (tx_mode inside {TX_MODE_CONTROL, TX_MODE_FLITS})
                                         : (tx_mode == TX_MODE_FLITS));

  control_flit_fields :
  assert property (@(posedge clk) disable iff (!checking)
      beat_valid && beat_first && header.flit_type == FLIT_CONTROL |->
      header.seq == '0 && header.record_count == '0 && link_ctrl == '0);

  // Link control is taken exactly at beat 0 of idle and payload flits, reported a cycle later
  taken_at_first_beat :
  assert property (@(posedge clk) disable iff (!checking) lc_taken |-> $past(
      beat_take && beat_first && header.flit_type != FLIT_CONTROL
  ));

  taken_every_flit :
  assert property (@(posedge clk) disable iff (!checking)
      beat_take && beat_first && header.flit_type != FLIT_CONTROL |=> lc_taken);

  // The field holds the choice and grant counters of the cycle before the take
  link_ctrl_from_previous_cycle :
  assert property (@(posedge clk) disable iff (!checking)
      beat_take && beat_first && header.flit_type != FLIT_CONTROL |->
      link_ctrl == link_ctrl_before);

  link_ctrl_kind_legal :
  assert property (@(posedge clk) disable iff (!checking)
      beat_take && beat_first && header.flit_type != FLIT_CONTROL |-> link_ctrl.kind != LC_NONE);

  // Retry writes: eight contiguous beats, never into a full window
  write_framing :
  assert property (@(posedge clk) disable iff (!checking)
      write_valid |->
      (write_first == (write_index == '0)) && (write_last == (write_index == LAST_BEAT)));

  write_contiguous :
  assert property (@(posedge clk) disable iff (!checking) write_valid && !write_last |=> write_valid);

  write_flags_qualified :
  assert property (@(posedge clk) disable iff (!checking) (write_first || write_last) |-> write_valid);

  write_not_full :
  assert property (@(posedge clk) disable iff (!checking) write_first |-> !full);

  // The stored CRC follows every last beat after a fixed time
  crc_after_last_beat :
  assert property (@(posedge clk) disable iff (!checking) write_valid && write_last |-> ##3 write_crc_valid);

  crc_only_after_last_beat :
  assert property (@(posedge clk) disable iff (!checking) write_crc_valid |-> $past(
      write_valid && write_last, 3
  ));

  // Replay offers
  replay_start_pending :
  assert property (@(posedge clk) disable iff (!checking) replay_start |-> replay_pending);

  replay_beat_last_matches :
  assert property (@(posedge clk) disable iff (!checking)
      replay_beat_valid && replay_beat_ready |-> replay_beat_last == entry_last);

  // Neighbour contracts the sequencer relies on
  replay_first_beat_in_time :
  assert property (@(posedge clk) disable iff (!checking) replay_start |=> replay_beat_valid);

  // A session end discards the packer's flit buffers, so an offered flit may vanish then
  packer_valid_held :
  assert property (@(posedge clk) disable iff (!checking)
      flit_valid && !(flit_ready && flit_last) && !session_end |=> flit_valid);

  packer_last_on_beat_7 :
  assert property (@(posedge clk) disable iff (!checking)
      flit_valid && flit_ready |-> flit_last == write_last);

  // Output buffer and bookkeeping
  buffer_bounded :
  assert property (@(posedge clk) disable iff (!checking)
      buffer_count <= (BEAT_INDEX_WIDTH + 1)'(BEATS_PER_FLIT));

  buffer_no_overflow :
  assert property (@(posedge clk) disable iff (!checking)
      buffer_write && buffer_count == (BEAT_INDEX_WIDTH + 1)'(BEATS_PER_FLIT) |-> beat_take);

  crc_with_last_beat :
  assert property (@(posedge clk) disable iff (!checking)
      buffer_write && buffer_write_last |-> crc_ready);

  owed_no_underflow :
  assert property (@(posedge clk) disable iff (!checking) beat_take |-> owed != '0);

  first_beat_of_staged_flit :
  assert property (@(posedge clk) disable iff (!checking) beat_take && beat_first |-> staged_valid);

  // Without an upset every packer beat reaches the CRC with the parity it had at the ingress
  packer_parity_holds :
  assert property (@(posedge clk) disable iff (!checking) !parity_error);

  events_own_field_only :
  assert property (@(posedge clk) disable iff (!checking) other_events == '0);

  flit_sent_on_new_payload :
  assert property (@(posedge clk) disable iff (!checking)
      events.flit_sent |-> beat_take && beat_first && header.flit_type == FLIT_PAYLOAD);

endmodule

bind um_sequencer um_sequencer_checker u_sequencer_checker (
    .clk,
    .rst_n,
    .flit_valid(flit_in.valid),
    .flit_ready(flit_in.ready),
    .flit_last(flit_in.last),
    .full(retry.full),
    .write_valid(retry.write_valid),
    .write_first(retry.write_first),
    .write_last(retry.write_last),
    .write_crc_valid(retry.write_crc_valid),
    .replay_pending(retry.replay_pending),
    .replay_start(retry.replay_start),
    .replay_beat_valid(retry.replay_beat_valid),
    .replay_beat_ready(retry.replay_beat_ready),
    .replay_beat_last(retry.replay_beat_last),
    .lc_taken(tx_lc.taken),
    .lc_kind(tx_lc.kind),
    .lc_seq(tx_lc.seq),
    .grant_counter(credit.grant_counter),
    .beat_valid(beat_out.valid),
    .beat_ready(beat_out.ready),
    .beat_first(beat_out.first),
    .beat_last(beat_out.last),
    .beat_data(beat_out.data),
    .tx_mode(mode_seen),
    .session_end(link.session_end),
    .entry_last(u_select.entry_last),
    .buffer_write(u_merge.in_valid),
    .buffer_write_last(u_merge.in_last),
    .buffer_count(u_merge.write_pointer - u_merge.read_pointer),
    .crc_ready(u_crc.partial_valid),
    .owed(u_select.owed),
    .staged_valid(u_select.staged_valid),
    .parity_error(u_select.parity_error),
    .events,
    .buffer_flush(u_merge.flush),
    .head_first(u_merge.entries[u_merge.read_pointer[BEAT_INDEX_WIDTH-1:0]].flags.first),
    .head_type(u_merge.entries[u_merge.read_pointer[BEAT_INDEX_WIDTH-1:0]].flags.flit_type)
);
