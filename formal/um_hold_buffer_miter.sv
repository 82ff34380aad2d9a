// Miter of the hold buffer against its version before the one-cycle-later lost beat
module um_hold_buffer_miter
  import um_pkg::*;
#(
    parameter int unsigned SEQ_BITS   = 4,
    parameter int unsigned HOLD_FLITS = 4,
    parameter int unsigned FLIT_BEATS = 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                write_valid,
    input logic       [        BEAT_WIDTH-1:0] write_data,
    input logic                                write_first,
    input logic                                write_last,
    input logic       [          SEQ_BITS-1:0] write_seq,
    input logic       [RECORD_COUNT_WIDTH-1:0] write_record_count,
    input directory_t                          write_directory,
    input logic                                drop_beyond_gap,
    input logic                                session_restart,
    input logic                                release_ready
);

  um_hold_if hold_previous ();
  um_hold_if hold_current ();
  um_release_if release_previous ();
  um_release_if release_current ();
  um_link_status_if link ();
  logic [5:0] occupancy_previous;
  logic [5:0] occupancy_current;

  // Shared inputs
  assign hold_previous.write_valid = write_valid;
  assign hold_previous.write_data = write_data;
  assign hold_previous.write_first = write_first;
  assign hold_previous.write_last = write_last;
  assign hold_previous.write_seq = SEQ_WIDTH'(write_seq);
  assign hold_previous.write_record_count = write_record_count;
  assign hold_previous.write_directory = write_directory;
  assign hold_previous.drop_beyond_gap = drop_beyond_gap;
  assign hold_previous.session_restart = session_restart;
  assign release_previous.ready = release_ready;

  assign hold_current.write_valid = write_valid;
  assign hold_current.write_data = write_data;
  assign hold_current.write_first = write_first;
  assign hold_current.write_last = write_last;
  assign hold_current.write_seq = SEQ_WIDTH'(write_seq);
  assign hold_current.write_record_count = write_record_count;
  assign hold_current.write_directory = write_directory;
  assign hold_current.drop_beyond_gap = drop_beyond_gap;
  assign hold_current.session_restart = session_restart;
  assign release_current.ready = release_ready;

  // The hold buffer reads none of the link state
  always_comb begin
    link.state = LINK_UP;
    link.tx_mode = TX_MODE_FLITS;
    link.tx_lanes = '0;
    link.rx_lanes = '0;
    link.tx_lane_enable = '0;
    link.local_param = '0;
    link.rx_enable = 1'b1;
    link.accept_messages = 1'b1;
    link.link_up = 1'b0;
    link.far_expected_seq = '0;
    link.retrain = 1'b0;
    link.session_end = 1'b0;
  end

  um_hold_buffer_previous #(
      .SEQ_BITS  (SEQ_BITS),
      .HOLD_FLITS(HOLD_FLITS),
      .FLIT_BEATS(FLIT_BEATS)
  ) u_previous (
      .clk,
      .rst_n,
      .hold       (hold_previous),
      .release_out(release_previous),
      .link,
      .occupancy  (occupancy_previous)
  );

  um_hold_buffer #(
      .SEQ_BITS  (SEQ_BITS),
      .HOLD_FLITS(HOLD_FLITS),
      .FLIT_BEATS(FLIT_BEATS)
  ) u_current (
      .clk,
      .rst_n,
      .hold       (hold_current),
      .release_out(release_current),
      .link,
      .occupancy  (occupancy_current)
  );

`ifdef UM_FORMAL
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned SIDEBANDS = (OUT_DEPTH + FLIT_BEATS - 1) / FLIT_BEATS;

  // Cycle count, saturating at 2
  logic [1:0] formal_cycle = 2'd0;

  always_ff @(posedge clk) begin
    if (formal_cycle != 2'd2) begin
      formal_cycle <= formal_cycle + 1'b1;
    end
  end

  logic settled;

  assign settled = formal_cycle != 2'd0;

  // Reset first, then the solver may reset again at any cycle
  always_comb begin
    if (formal_cycle == 2'd0) begin
      assume (!rst_n);
    end
  end

  // Registers without a reset hold the same values in both copies after the first reset
  // cycle, as two copies started from one power-up state would
  always_comb begin
    if (formal_cycle == 2'd1) begin
      assume (u_previous.write_directory == u_current.write_directory);
      assume (u_previous.tail == u_current.tail);
      for (int k = 0; k < OUT_DEPTH; k++) begin
        assume (u_previous.out_entry[k] == u_current.out_entry[k]);
      end
      for (int k = 0; k < SIDEBANDS; k++) begin
        assume (u_previous.out_sideband[k] == u_current.out_sideband[k]);
      end
    end
  end

  // Store outputs
  // The stores are cut by the script, so their read data and flags are free in every cycle,
  // and uncorrectable beats land wherever the solver puts them. Both copies see the same
  // values, which is what two stores with the same contents return while the read ports below
  // stay equal.
  a_store_read_data :
  assume property (@(posedge clk) u_previous.u_store.read_data == u_current.u_store.read_data);

  a_store_uncorrectable :
  assume property (@(posedge clk)
      u_previous.u_store.read_uncorrectable == u_current.u_store.read_uncorrectable);

  a_store_corrected :
  assume property (@(posedge clk)
      u_previous.u_store.read_corrected == u_current.u_store.read_corrected);

  // Store ports agree
  store_write_enable :
  assert property (@(posedge clk)
      !settled || u_previous.u_store.write_enable == u_current.u_store.write_enable);

  store_write_address :
  assert property (@(posedge clk)
      !settled || !u_previous.u_store.write_enable
      || u_previous.u_store.write_address == u_current.u_store.write_address);

  store_write_data :
  assert property (@(posedge clk)
      !settled || !u_previous.u_store.write_enable
      || u_previous.u_store.write_data == u_current.u_store.write_data);

  store_read_enable :
  assert property (@(posedge clk)
      !settled || u_previous.u_store.read_enable == u_current.u_store.read_enable);

  store_read_address :
  assert property (@(posedge clk)
      !settled || !u_previous.u_store.read_enable
      || u_previous.u_store.read_address == u_current.u_store.read_address);

  // Hold port
  out_release_seq :
  assert property (@(posedge clk)
      !settled || hold_previous.release_seq == hold_current.release_seq);

  out_slot_valid :
  assert property (@(posedge clk) !settled || hold_previous.slot_valid == hold_current.slot_valid);

  out_release_active :
  assert property (@(posedge clk)
      !settled || hold_previous.release_active == hold_current.release_active);

  out_empty :
  assert property (@(posedge clk) !settled || hold_previous.empty == hold_current.empty);

  out_occupancy :
  assert property (@(posedge clk) !settled || occupancy_previous == occupancy_current);

  // Release port
  out_valid :
  assert property (@(posedge clk) !settled || release_previous.valid == release_current.valid);

  out_data :
  assert property (@(posedge clk) !settled || release_previous.data == release_current.data);

  out_first :
  assert property (@(posedge clk) !settled || release_previous.first == release_current.first);

  out_last :
  assert property (@(posedge clk) !settled || release_previous.last == release_current.last);

  out_record_count :
  assert property (@(posedge clk)
      !settled || release_previous.record_count == release_current.record_count);

  out_directory :
  assert property (@(posedge clk)
      !settled || release_previous.directory == release_current.directory);

  // Helper invariants for k-induction
  // Registers that both versions share are equal. The current version's slots and release
  // state equal the previous ones as masked by dropping, and its R as the port shows it. In
  // the cycle after a lost beat its own R is free, because only logic that the stop holds
  // idle reads it there.
  lemma_write_state :
  assert property (@(posedge clk)
      !settled || (u_previous.write_state == u_current.write_state
      && u_previous.write_active_seq == u_current.write_active_seq
      && u_previous.write_directory == u_current.write_directory));

  lemma_reads :
  assert property (@(posedge clk)
      !settled || (u_previous.read_flight == u_current.read_flight
      && u_previous.read_landing == u_current.read_landing
      && u_previous.read_issued == u_current.read_issued
      && u_previous.read_tag == u_current.read_tag));

  lemma_lost :
  assert property (@(posedge clk) !settled || u_previous.lost == u_current.lost);

  lemma_tail :
  assert property (@(posedge clk) !settled || u_previous.tail == u_current.tail);

  lemma_out_queue :
  assert property (@(posedge clk) !settled || u_previous.out_queue == u_current.out_queue);

  for (genvar k = 0; k < OUT_DEPTH; k++) begin : g_entry
    lemma_out_entry :
    assert property (@(posedge clk) !settled || u_previous.out_entry[k] == u_current.out_entry[k]);
  end

  for (genvar k = 0; k < SIDEBANDS; k++) begin : g_sideband
    lemma_out_sideband :
    assert property (@(posedge clk)
        !settled || u_previous.out_sideband[k] == u_current.out_sideband[k]);
  end

  lemma_slots :
  assert property (@(posedge clk) !settled || u_previous.slot_valid == u_current.slot_valid);

  lemma_release_state :
  assert property (@(posedge clk) !settled || u_previous.release_state == u_current.release_state);

  lemma_release_seq :
  assert property (@(posedge clk)
      !settled || u_previous.release_seq == u_current.visible_release_seq);

  // Lost beats the proof must reach: any, one after R has moved on to the next flit, one in
  // the cycle of a session restart, one whose restart starts the next release at once, and
  // one with beats still queued
  cover_lost_beat :
  cover property (@(posedge clk) settled && rst_n && u_current.lose);

  cover_lost_after_step :
  cover property (@(posedge clk)
      settled && rst_n && u_current.dropping && u_current.lost
      && u_current.release_seq != u_current.lose_seq);

  cover_lost_at_restart :
  cover property (@(posedge clk) settled && rst_n && u_current.dropping && !u_current.lost);

  cover_release_while_dropping :
  cover property (@(posedge clk) settled && rst_n && u_current.dropping && u_current.release_start);

  cover_lost_behind_queue :
  cover property (@(posedge clk)
      settled && rst_n && u_current.dropping && u_current.lost && release_current.valid);
`endif

endmodule
