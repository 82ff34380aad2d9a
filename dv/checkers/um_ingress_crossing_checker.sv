// Assertions bound into the ingress crossing
module um_ingress_crossing_checker
  import um_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         core_pending,
    input logic                         core_fault,
    input logic                         core_tvalid,
    input logic                         core_tready,
    input logic [       BEAT_WIDTH-1:0] core_tdata,
    input logic [       KEEP_WIDTH-1:0] core_tkeep,
    input logic                         core_tlast,
    input logic [BEAT_PARITY_WIDTH-1:0] core_parity,
    input logic                         read_enable,
    input logic                         head_ready,
    input logic                         head_marker,
    input logic                         head_control_parity,
    input logic [BEAT_PARITY_WIDTH-1:0] head_data_parity,
    input logic                         message_open,
    input logic [                  2:0] message_open_copy,
    input logic [                  2:0] session_copy,
    input logic                         s_clk,
    input logic                         s_rst_n,
    input logic                         s_tvalid,
    input logic                         s_tready,
    input logic                         port_pending,
    input logic                         port_run,
    input logic                         port_zero,
    input logic                         ready_next,
    input logic                         source_open,
    input logic                         draining,
    input logic                         marker_owed,
    input logic                         marker_load,
    input logic                         write_enable,
    input logic                         write_full,
    input logic                         entering,
    input logic                         entry_valid,
    input logic [                  5:0] port_state_copy0,
    input logic [                  5:0] port_state_copy1,
    input logic [                  5:0] port_state_copy2,
    input logic [                  2:0] port_reset_copy
);

  localparam logic [KEEP_WIDTH-1:0] ABORT_KEEP = {{(KEEP_WIDTH - 1) {1'b1}}, 1'b0};
  // The port may still take a beat at the first four of its edges after the core's reset edge
  localparam int unsigned OPEN_EDGES = 4;

  // A test that flips copies runs with +um_ingress_upsets, which turns off the checks on single
  // copies and on the fault output. Every other check stays on.
  bit upsets_injected;

  initial begin
    upsets_injected = $test$plusargs("um_ingress_upsets");
  end

  function automatic logic counted_edge();
    return $realtime > 0.0;
  endfunction

  // The coverage build counts every disable iff and warns that the time read in counted_edge()
  // may be evaluated twice. Reading the time twice in one step gives the same value.
  /* verilator lint_off SIDEEFFECT */

  logic checking;
  logic reset_seen;

  um_reset_seen u_reset_seen (
      .clk,
      .rst_n,
      .reset_seen,
      .checking
  );

  // Port handshake and reset
  a_no_ready_in_port_reset :
  assert property (@(posedge s_clk) disable iff (!counted_edge()) !s_rst_n |-> !s_tready);
  a_ready_computed_low_pending_in_reset :
  assert property (@(posedge s_clk) disable iff (!counted_edge())
      !s_rst_n && port_pending |-> !ready_next);
  a_ready_computed_low_pending :
  assert property (@(posedge s_clk) disable iff (!counted_edge()) port_pending |-> !ready_next);
  a_write_room :
  assert property (@(posedge s_clk) disable iff (!counted_edge()) write_enable |-> !write_full);
  a_register_free :
  assert property (@(posedge s_clk) disable iff (!counted_edge() || port_zero)
      entering |-> !entry_valid || write_enable);
  a_no_take_with_marker_owed :
  assert property (@(posedge s_clk) disable iff (!counted_edge())
      marker_owed |-> !(s_tvalid && s_tready));

  // Marker
  // A marker is written only for a message that a port reset cut while it was open and not
  // drained, and the port side writes it before it takes another beat.
  /* verilator lint_off PROCASSINIT */
  logic        cut_open = 1'b0;
  int unsigned port_started = 0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge s_clk) begin
    if (counted_edge()) begin
      if (port_started < 3) begin
        port_started <= port_started + 1;
      end
      if (!s_rst_n && source_open && !draining) begin
        cut_open <= 1'b1;
      end else if (s_rst_n && (marker_load || port_zero)) begin
        cut_open <= 1'b0;
      end
    end
  end

  a_marker_only_after_cut :
  assert property (@(posedge s_clk) disable iff (!counted_edge() || upsets_injected)
      marker_load |-> cut_open);

  // Abort beat
  a_marker_abort_beat :
  assert property (@(posedge clk) disable iff (!checking)
      head_ready && head_marker && message_open |-> core_tvalid && core_tlast
      && core_tkeep == ABORT_KEEP && core_tdata == '0 && core_parity == '0);
  a_marker_dropped :
  assert property (@(posedge clk) disable iff (!checking)
      head_ready && head_marker && !message_open |-> !core_tvalid && read_enable);

  // A marker follows a beat of the message it closes, and every flush forgets a marker owed, so
  // the drop above is a guard that only an upset can reach
  a_marker_never_dropped :
  assert property (@(posedge clk) disable iff (!checking || upsets_injected)
      head_ready && head_marker |-> message_open);

  // The marker's control parity is one, because TKEEP 0xFFFFFFFE, TLAST and the marker bit hold
  // an odd number of ones, and its data parity is zero
  a_marker_parity :
  assert property (@(posedge clk) disable iff (!checking || upsets_injected)
      head_ready && head_marker |-> head_control_parity && head_data_parity == '0);

  // Packer handshake
  a_beat_held :
  assert property (@(posedge clk) disable iff (!checking)
      core_tvalid && !core_tready |=> !rst_n || core_tvalid && $stable(
      core_tdata
  ) && $stable(
      core_tkeep
  ) && $stable(
      core_tlast
  ) && $stable(
      core_parity
  ));
  a_parity_matches :
  assert property (@(posedge clk) disable iff (!checking || upsets_injected)
      core_tvalid |-> core_parity == beat_parity(
      core_tdata
  ));
  a_no_fault :
  assert property (@(posedge clk) disable iff (!checking || upsets_injected) !core_fault);

  // Copies agree
  a_port_state_copies_agree :
  assert property (@(posedge s_clk) disable iff (port_started < 2 || upsets_injected)
      port_state_copy0 == port_state_copy1 && port_state_copy1 == port_state_copy2);
  a_message_open_copies_agree :
  assert property (@(posedge clk) disable iff (!checking || upsets_injected)
      message_open_copy == '0 || message_open_copy == '1);
  a_session_copies_agree :
  assert property (@(posedge clk) disable iff (!checking || upsets_injected)
      session_copy == '0 || session_copy == '1);
  a_port_reset_copies_agree :
  assert property (@(posedge s_clk) disable iff (port_started < 2 || upsets_injected)
      port_reset_copy == '0 || port_reset_copy == '1);

  // Closing bound of a core reset
  // The reset edge is the first clk edge at which this unit's rst_n is low. From the fifth port
  // edge after it no beat is taken until the flush is done, which is when the port side runs
  // again after the core side has seen its flush end. A port edge in the same instant as the
  // reset edge is not after it, and reads the count from before it.
  /* verilator lint_off PROCASSINIT */
  int unsigned reset_edges = 0;
  logic        rst_n_before = 1'b1;
  logic        flush_ended = 1'b0;
  int unsigned reset_edges_seen = 0;
  int unsigned port_edges = 0;
  logic        window_closed = 1'b1;
  // Beats the checker judged inside a window, which a test can read to see that it ran
  int unsigned window_edges = 0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (counted_edge()) begin
      rst_n_before <= rst_n;
      if (!rst_n && rst_n_before) begin
        reset_edges <= reset_edges + 1;
        flush_ended <= 1'b0;
      end else if (rst_n && !core_pending && reset_edges != 0) begin
        flush_ended <= 1'b1;
      end
    end
  end

  always_ff @(posedge s_clk) begin
    automatic int unsigned edge_number;
    automatic logic closed;
    if (counted_edge() && reset_edges != 0) begin
      edge_number = port_edges + 1;
      closed = window_closed;
      if (reset_edges != reset_edges_seen) begin
        edge_number = 1;
        closed = 1'b0;
      end
      if (!closed && edge_number > OPEN_EDGES) begin
        window_edges <= window_edges + 1;
        a_closed_after_core_reset :
        assert (!(s_tvalid && s_tready))
        else
          $error("beat taken at port edge %0d after the reset edge, flush not done", edge_number);
      end
      if (flush_ended && port_run) begin
        closed = 1'b1;
      end
      reset_edges_seen <= reset_edges;
      port_edges <= edge_number;
      window_closed <= closed;
    end
  end

  // Corners
  c_marker_abort :
  cover property (@(posedge clk) read_enable && head_marker && message_open);
  c_drain :
  cover property (@(posedge s_clk) draining && s_tvalid && s_tready);

  /* verilator lint_on SIDEEFFECT */

endmodule

bind um_ingress_crossing um_ingress_crossing_checker u_checker (
    .clk,
    .rst_n,
    .core_pending,
    .core_fault,
    .core_tvalid,
    .core_tready,
    .core_tdata,
    .core_tkeep,
    .core_tlast,
    .core_parity,
    .read_enable,
    .head_ready,
    .head_marker(head.marker),
    .head_control_parity(head.control_parity),
    .head_data_parity(head.data_parity),
    .message_open(message_open_q),
    .message_open_copy({u_message_open.copy2_q, u_message_open.copy1_q, u_message_open.copy0_q}),
    .session_copy,
    .s_clk,
    .s_rst_n,
    .s_tvalid,
    .s_tready,
    .port_pending,
    .port_run,
    .port_zero,
    .ready_next(port_state_d.ready),
    .source_open(port_state_q.source_open),
    .draining(port_state_q.draining),
    .marker_owed(port_state_q.marker_owed),
    .marker_load,
    .write_enable,
    .write_full,
    .entering,
    .entry_valid(port_state_q.entry_valid),
    .port_state_copy0(u_port_state.copy0_q),
    .port_state_copy1(u_port_state.copy1_q),
    .port_state_copy2(u_port_state.copy2_q),
    .port_reset_copy
);
