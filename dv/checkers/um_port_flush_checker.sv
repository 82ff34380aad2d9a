// Assertions on the port flush: copies, Gray steps, the order of zeros and runs, port reset hold
module um_port_flush_checker (
    input logic            clk,
    input logic            rst_n,
    input logic            core_pending,
    input logic            core_zero,
    input logic            core_run,
    input logic            port_clk,
    input logic            port_rst_n,
    input logic            port_run,
    input logic            port_zero,
    // Core state copies: S, R, G, answered, zeroed from the top bit down
    input logic [2:0][6:0] core_copy,
    // Port state copies: D, zeroed, agreed from the top bit down
    input logic [2:0][3:0] port_copy,
    input logic [6:0]      core_state,
    input logic [3:0]      port_state
);

  // A test that flips copies or synchronizer flops runs with +um_port_flush_upsets, which turns
  // off the checks on single copies. Every other check stays on.
  bit upsets_injected;

  initial begin
    upsets_injected = $test$plusargs("um_port_flush_upsets");
  end

  logic starting;
  logic [1:0] request;
  logic [1:0] grant;
  logic [1:0] done;
  logic port_moves;

  assign starting = core_state[6];
  assign request = core_state[5:4];
  assign grant = core_state[3:2];
  assign done = port_state[3:2];
  // The crossing gates its port side with the port reset
  assign port_moves = port_run && port_rst_n;

  // Edges at 0 ps are not counted, because Verilator can clock this checker at its first settle
  function automatic logic counted_edge();
    return $realtime > 0.0;
  endfunction

  // The coverage build counts every disable iff and warns that the time read in counted_edge()
  // may be evaluated twice. Reading the time twice in one step gives the same value.
  /* verilator lint_off SIDEEFFECT */

  // Edge counts across the crossing
  // Each edge gets its number after the other side's last event, saturating at 7. An event that
  // meets an edge at the same instant is counted from the next edge, as a flop would take it.
  /* verilator lint_off PROCASSINIT */
  realtime port_change_time = -1.0;
  realtime core_zero_time = -1.0;
  realtime reset_edge_time = -1.0;
  realtime core_edge_time = -1.0;
  realtime port_edge_time = -1.0;
  int unsigned core_edges_after_port = 7;
  int unsigned port_edges_after_zero = 7;
  int unsigned port_edges_after_reset = 7;
  logic core_started = 1'b0;
  logic port_started = 1'b0;
  int unsigned flushes_done = 0;
  logic core_run_past = 1'b0;
  // The port side has moved since its last zero, as at power-on
  logic port_moved = 1'b1;
  // Last port zero that found the pointer moved since the zero before
  realtime port_zero_time = -1.0;
  realtime reset_time = -1.0;
  /* verilator lint_on PROCASSINIT */

  function automatic int unsigned numbered(input int unsigned edges, input realtime event_time,
                                           input realtime last_edge);
    if (event_time >= last_edge && event_time >= 0.0) begin
      return 1;
    end
    return edges >= 7 ? 7 : edges + 1;
  endfunction

  // Numbers of the edge at hand
  int unsigned core_edge_after_port;
  int unsigned port_edge_after_zero;
  int unsigned port_edge_after_reset;

  always_comb begin
    core_edge_after_port  = numbered(core_edges_after_port, port_change_time, core_edge_time);
    port_edge_after_zero  = numbered(port_edges_after_zero, core_zero_time, port_edge_time);
    port_edge_after_reset = numbered(port_edges_after_reset, reset_edge_time, port_edge_time);
  end

  always @(posedge clk) begin
    if (counted_edge()) begin
      core_started <= 1'b1;
      core_edge_time <= $realtime;
      core_edges_after_port <= core_edge_after_port;
      if (core_zero) begin
        core_zero_time <= $realtime;
      end
      if (!rst_n && !starting) begin
        reset_edge_time <= $realtime;
      end
      if (!rst_n) begin
        reset_time <= $realtime;
      end
      core_run_past <= core_run;
      if (core_run && !core_run_past) begin
        flushes_done <= flushes_done + 1;
      end
    end
  end

  always @(posedge port_clk) begin
    if (counted_edge()) begin
      port_started <= 1'b1;
      port_edge_time <= $realtime;
      port_edges_after_zero <= port_edge_after_zero;
      port_edges_after_reset <= port_edge_after_reset;
      // Zeros after the first find the pointer at zero, so only moves and the zero after them
      // change the port side's pointer
      if ((port_zero && port_moved) || port_moves) begin
        port_change_time <= $realtime;
      end
      if (port_moves) begin
        port_moved <= 1'b1;
      end else if (port_zero) begin
        port_moved <= 1'b0;
      end
      if (port_zero && port_moved) begin
        port_zero_time <= $realtime;
      end
    end
  end

  // Order of zeros and runs
  // A side never zeroes while the other runs. The port side may repeat a zero after the core
  // side runs again, when it still sees the S of a reset that joined a pending flush, which
  // changes nothing because it has not moved since. The core side zeroes at the fourth core edge after
  // the port side's pointer last changed or later, and the port side moves at the fourth port
  // edge after the core side's zero or later, so each zeroed pointer has crossed before the
  // other side uses it.
  a_core_run_port_zero :
  assert property (@(posedge clk) disable iff (!counted_edge()) !(core_run && port_zero && port_moved));
  a_port_run_core_zero :
  assert property (@(posedge port_clk) disable iff (!counted_edge()) !(port_moves && core_zero));
  a_core_zero_settled :
  assert property (@(posedge clk) disable iff (!counted_edge()) core_zero |->
      core_edge_after_port >= 4);
  a_port_run_settled :
  assert property (@(posedge port_clk) disable iff (!counted_edge()) port_moves |->
      port_edge_after_zero >= 4);

  // Each side moves only after the other side's last zero has been followed by its own, where a
  // port zero counts only when the port side has moved since the zero before, and each side
  // zeroes only in a flush: the port side, when it has moved since its last zero, only after a
  // core reset since the core side's last zero, and the core side only once the port side has
  // zeroed since it last moved.
  a_port_moves_in_run :
  assert property (@(posedge port_clk) disable iff (!counted_edge()) port_moves |->
      port_zero_time < 0.0 || core_zero_time > port_zero_time);
  a_core_moves_after_zero :
  assert property (@(posedge clk) disable iff (!counted_edge()) core_run |->
      core_zero_time >= 0.0 && core_zero_time > port_zero_time);
  a_port_zero_in_flush :
  assert property (@(posedge port_clk) disable iff (!counted_edge()) port_zero && port_moved |->
      core_zero_time < 0.0 || reset_time > core_zero_time);
  a_core_zero_in_flush :
  assert property (@(posedge clk) disable iff (!counted_edge()) core_zero |-> !port_moved);

  // A core reset closes the port from the fifth port edge after its reset edge
  a_port_closed :
  assert property (@(posedge port_clk) disable iff (!counted_edge())
      core_pending && port_edge_after_reset >= 5 && reset_edge_time >= 0.0 |-> !port_moves);

  // Port reset
  // The flush logic holds, so D stays and nothing is zeroed.
  a_port_reset_no_zero :
  assert property (@(posedge port_clk) disable iff (!counted_edge()) !port_rst_n |-> !port_zero);
  a_port_reset_done_held :
  assert property (@(posedge port_clk) disable iff (!counted_edge())
      port_started && !port_rst_n |=> done == $past(
      done
  ));

  // Gray steps
  a_request_one_step :
  assert property (@(posedge clk) disable iff (!counted_edge() || !core_started) 1'b1 |=> $countones(
      request ^ $past(request)
  ) <= 1);
  a_grant_one_step :
  assert property (@(posedge clk) disable iff (!counted_edge() || !core_started) 1'b1 |=> $countones(
      grant ^ $past(grant)
  ) <= 1);
  a_done_one_step :
  assert property (@(posedge port_clk) disable iff (!counted_edge() || !port_started) 1'b1 |=> $countones(
      done ^ $past(done)
  ) <= 1);

  // Copies agree from each side's first edge
  for (genvar copy = 0; copy < 3; copy++) begin : g_copy
    logic [1:0] request_copy;
    logic [1:0] grant_copy;
    logic [1:0] done_copy;

    assign request_copy = core_copy[copy][5:4];
    assign grant_copy = core_copy[copy][3:2];
    assign done_copy = port_copy[copy][3:2];

    a_core_copy_agrees :
    assert property (@(posedge clk) disable iff (upsets_injected || !counted_edge() || !core_started)
        1'b1 |-> core_copy[copy] == core_state);
    a_port_copy_agrees :
    assert property (@(posedge port_clk) disable iff (upsets_injected || !counted_edge() || !port_started)
        1'b1 |-> port_copy[copy] == port_state);
    a_request_copy_one_step :
    assert property (@(posedge clk) disable iff (upsets_injected || !counted_edge() || !core_started)
        1'b1 |=> $countones(
        request_copy ^ $past(request_copy)
    ) <= 1);
    a_grant_copy_one_step :
    assert property (@(posedge clk) disable iff (upsets_injected || !counted_edge() || !core_started)
        1'b1 |=> $countones(
        grant_copy ^ $past(grant_copy)
    ) <= 1);
    a_done_copy_one_step :
    assert property (@(posedge port_clk) disable iff (upsets_injected || !counted_edge() || !port_started)
        1'b1 |=> $countones(
        done_copy ^ $past(done_copy)
    ) <= 1);
  end

  // Corners
  c_flush_done :
  cover property (@(posedge clk) core_run && flushes_done >= 2);
  c_port_runs :
  cover property (@(posedge port_clk) port_moves && !$past(port_moves));
  c_reset_in_release :
  cover property (@(posedge clk) !rst_n && !starting && request != grant);

  /* verilator lint_on SIDEEFFECT */

endmodule

bind um_port_flush um_port_flush_checker u_checker (
    .clk,
    .rst_n,
    .core_pending,
    .core_zero,
    .core_run,
    .port_clk,
    .port_rst_n,
    .port_run,
    .port_zero,
    .core_copy,
    .port_copy,
    .core_state,
    .port_state
);
