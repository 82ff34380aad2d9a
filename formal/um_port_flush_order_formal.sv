// Proof top of the port flush alone: the order of zeros and runs that the crossing FIFO needs
module um_port_flush_order_formal #(
    // Run by hand with a bounded engine: the step at which this fails is the first at which the
    // port side runs again after a flush
    parameter bit REACH = 1'b0,
    // Start from a flush that is done and settled on both sides instead of from power-on, so
    // that a bounded run reaches through a whole flush
    parameter bit FROM_RUN = 1'b0
) (
    // The flops on this clock become flops of the proof's own step (formalff -clk2ff in the
    // script), so the ghost state below sees every step
    input logic formal_clk,

    input logic clk,
    input logic rst_n,
    input logic port_clk,
    input logic port_rst_n,

    // The port side moves data when it may and this choice is set
    input logic port_choice
);

  typedef enum logic [2:0] {
    POWER_ON,
    RUN,
    DRAIN,
    PORT_ZEROED,
    CORE_ZEROED
  } flush_state_t;

  // Edges of one side's clock after a pointer change of the other side, by which the change has
  // passed both synchronizer stages
  localparam logic [1:0] SETTLED = 2'd3;
  // Port edges after the reset edge at which the port may still move
  localparam logic [2:0] CLOSING = 3'd4;

  logic core_pending;
  logic core_zero;
  logic core_run;
  logic port_pending;
  logic port_zero;
  logic port_run;
  logic port_enable;

  um_port_flush u_flush (
      .clk,
      .rst_n,
      .core_pending,
      .core_zero,
      .core_run,
      .port_clk,
      .port_rst_n,
      .port_pending,
      .port_zero,
      .port_run
  );

  // The crossing gates its port side with the port reset
  assign port_enable = port_run && port_rst_n && port_choice;

  // Previous step
  logic       first_step = 1'b1;
  logic       clk_past;
  logic       port_clk_past;
  logic       rst_n_past;
  logic       port_rst_n_past;
  logic       port_choice_past;
  logic       port_enable_past;
  logic       port_zero_past;
  logic       core_zero_past;
  logic       core_run_past;
  logic [1:0] request_past;
  logic       starting_past;
  logic [1:0] grant_past;
  logic [1:0] done_past;

  always_ff @(posedge formal_clk) begin
    first_step       <= 1'b0;
    clk_past         <= clk;
    port_clk_past    <= port_clk;
    rst_n_past       <= rst_n;
    port_rst_n_past  <= port_rst_n;
    port_choice_past <= port_choice;
    port_enable_past <= port_enable;
    port_zero_past   <= port_zero;
    core_zero_past   <= core_zero;
    core_run_past    <= core_run;
    request_past     <= u_flush.core_state.request;
    starting_past    <= u_flush.core_state.starting;
    grant_past       <= u_flush.core_state.grant;
    done_past        <= u_flush.port_state.done;
  end

  // Events of this step
  // A flop takes its input from the step before its clock's rising edge.
  logic core_edge;
  logic port_edge;
  logic port_move;
  logic port_zeroed;
  logic core_zeroed;
  logic core_request;

  assign core_edge = clk && !clk_past && !first_step;
  assign port_edge = port_clk && !port_clk_past && !first_step;
  assign port_move = port_edge && port_enable_past;
  assign port_zeroed = port_edge && port_zero_past;
  assign core_zeroed = core_edge && core_zero_past;
  assign core_request = core_edge && !rst_n_past;

  // Power-on counts
  // Core edges in reset from the first one, and port edges after it
  logic       core_ticked = FROM_RUN;
  logic       port_ticked = FROM_RUN;
  logic       port_first_edge;
  logic       core_first_edge;
  logic       reset_seen = FROM_RUN;
  logic [1:0] reset_edges = FROM_RUN ? 2'd3 : 2'd0;
  logic [1:0] reset_edges_now;
  logic [1:0] port_edges_after_reset = FROM_RUN ? 2'd3 : 2'd0;
  logic [1:0] port_edges_after_reset_now;

  assign core_first_edge = core_edge && !core_ticked;
  assign port_first_edge = port_edge && !port_ticked;

  always_comb begin
    reset_edges_now = reset_edges;
    if (core_request && reset_edges != 2'd3) begin
      reset_edges_now = reset_edges + 2'd1;
    end
    port_edges_after_reset_now = port_edges_after_reset;
    if (reset_seen && port_edge && port_edges_after_reset != 2'd3) begin
      port_edges_after_reset_now = port_edges_after_reset + 2'd1;
    end
  end

  always_ff @(posedge formal_clk) begin
    core_ticked            <= core_ticked || core_edge;
    port_ticked            <= port_ticked || port_edge;
    reset_seen             <= reset_seen || core_request;
    reset_edges            <= reset_edges_now;
    port_edges_after_reset <= port_edges_after_reset_now;
  end

  // Environment
  // Inputs change only at an edge of their own clock, as flop outputs would. Both clocks start
  // low, and each may stop or run at any rate. At power-on rst_n is low at its first three
  // edges, and the port reset is low at every port edge up to the third one after the first core
  // edge in reset. After that both resets are free.
  always_comb begin
    if (first_step && FROM_RUN) begin
      assume (rst_n && port_rst_n);
    end
    if (first_step) begin
      assume (!clk && !port_clk);
    end else begin
      // A step in which neither clock moves changes nothing, so every step moves one
      assume (clk != clk_past || port_clk != port_clk_past);
    end
    if (!core_edge && !first_step) begin
      assume (rst_n == rst_n_past);
    end
    if (!port_edge && !first_step) begin
      assume (port_rst_n == port_rst_n_past);
      assume (port_choice == port_choice_past);
    end
    if (reset_edges_now != 2'd3) begin
      assume (!rst_n);
    end
    if (port_edges_after_reset_now != 2'd3) begin
      assume (!port_rst_n);
    end
  end

  // Settled start
  // Every copy holds G = D = R with S clear, every synchronizer stage holds its source, and the
  // port side has seen agreement for a cycle. The phase value itself is free.
  if (FROM_RUN) begin : g_from_run
    logic [1:0] phase;

    assign phase = u_flush.core_state.request;

    for (genvar copy = 0; copy < 3; copy++) begin : g_copy
      always_comb begin
        if (first_step) begin
          assume (u_flush.core_copy[copy] == {1'b0, phase, phase, 2'b00});
          assume (u_flush.port_copy[copy] == {phase, 2'b01});
          assume (u_flush.g_copy[copy].u_starting_sync.first_stage == 1'b0);
          assume (u_flush.g_copy[copy].u_starting_sync.sync_out == 1'b0);
          assume (u_flush.g_copy[copy].u_starting_sync.g_independent.held == 1'b0);
          assume (u_flush.g_copy[copy].u_request_sync.first_stage == phase);
          assume (u_flush.g_copy[copy].u_request_sync.sync_out == phase);
          assume (!u_flush.g_copy[copy].u_request_sync.g_gray_coded.value_held);
          assume (u_flush.g_copy[copy].u_grant_sync.first_stage == phase);
          assume (u_flush.g_copy[copy].u_grant_sync.sync_out == phase);
          assume (!u_flush.g_copy[copy].u_grant_sync.g_gray_coded.value_held);
          assume (u_flush.g_copy[copy].u_done_sync.first_stage == phase);
          assume (u_flush.g_copy[copy].u_done_sync.sync_out == phase);
          assume (!u_flush.g_copy[copy].u_done_sync.g_gray_coded.value_held);
        end
      end
    end
  end

  // Flush order
  // The states are those that the crossing FIFO's proof assumes, here followed from the events.
  // A flush starts with a core reset. The port side may go on until it first zeroes. The core
  // side's zero that ends the flush must come once its clock has had three edges since the
  // port's pointer last changed, and the port side may run again no sooner than the third edge of
  // its own clock after that zero.
  flush_state_t       flush_state = FROM_RUN ? RUN : POWER_ON;
  flush_state_t       flush_state_now;
  logic         [1:0] core_edges = FROM_RUN ? SETTLED : 2'd0;
  logic         [1:0] core_edges_now;
  logic         [1:0] port_edges = FROM_RUN ? SETTLED : 2'd0;
  logic         [1:0] port_edges_now;
  logic         [2:0] drain_edges = 3'd7;
  logic         [2:0] drain_edges_now;
  logic               port_first_zero;
  logic               port_change;
  logic               port_resumes;
  logic               core_final_zero;
  logic               requested = 1'b0;
  // The port side has moved since its last zero, as at power-on
  logic               port_moved = !FROM_RUN;

  assign port_first_zero = port_zeroed && (flush_state == DRAIN || flush_state == POWER_ON);
  assign port_change = port_move || port_first_zero || port_first_edge;
  // The port side resumes when it may move again, which the order properties below require to
  // come at least three port edges after the core side's zero
  assign port_resumes = flush_state == CORE_ZEROED && port_run && port_rst_n;
  assign core_final_zero = core_zeroed && core_edges == SETTLED
      && (flush_state == PORT_ZEROED || flush_state == CORE_ZEROED);

  always_comb begin
    core_edges_now = core_edges;
    if (port_change) begin
      core_edges_now = 2'd0;
    end else if (core_edge && core_edges != SETTLED) begin
      core_edges_now = core_edges + 2'd1;
    end
    port_edges_now = port_edges;
    if (core_zeroed || core_first_edge) begin
      port_edges_now = 2'd0;
    end else if (port_edge && port_edges != SETTLED) begin
      port_edges_now = port_edges + 2'd1;
    end
    drain_edges_now = drain_edges;
    // Port edges are counted from the reset edge, the first core edge in reset with S clear
    if (core_request && !starting_past) begin
      drain_edges_now = 3'd0;
    end else if (port_edge && drain_edges != 3'd7) begin
      drain_edges_now = drain_edges + 3'd1;
    end
  end

  always_comb begin
    flush_state_now = flush_state;
    case (flush_state)
      RUN: begin
        if (core_request) begin
          flush_state_now = DRAIN;
        end
      end
      POWER_ON, DRAIN: begin
        if (port_zeroed) begin
          flush_state_now = PORT_ZEROED;
        end
      end
      PORT_ZEROED: begin
        if (core_final_zero && !core_request) begin
          flush_state_now = CORE_ZEROED;
        end
      end
      // A core reset before the port side resumes leaves it free to resume, and it then drains
      // until its first zero. A zero before it resumes changes nothing, because it has not moved
      // since its last zero, and a core zero after it ends the new flush.
      CORE_ZEROED: begin
        if (port_resumes) begin
          flush_state_now = (requested || core_request) ? DRAIN : RUN;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge formal_clk) begin
    flush_state <= flush_state_now;
    core_edges <= core_edges_now;
    port_edges <= port_edges_now;
    drain_edges <= drain_edges_now;
    port_moved <= port_move || (port_moved && !port_zeroed);
    requested <= flush_state_now == CORE_ZEROED && (requested || core_request) && !core_final_zero;
  end

  // Reachability
  logic [1:0] runs = '0;

  always_ff @(posedge formal_clk) begin
    if (port_resumes && runs != '1) begin
      runs <= runs + 1'b1;
    end
  end

  always_comb begin
    if (!first_step) begin
      c_first_run : cover (flush_state == RUN && runs == 2'd1 && port_enable);
      c_second_run : cover (flush_state == RUN && runs == 2'd2 && port_enable);
      if (REACH) begin
        r_first_run : assert (!(flush_state == RUN && runs == 2'd1 && port_enable));
      end
    end
  end

  // Properties
  // The port side moves only in a run or in the drain before its first zero, and in the drain
  // only up to the fourth port edge after the reset edge. The core side moves only after its
  // final zero, which may come before the port side runs again. Neither side zeroes in a run,
  // and the core side not in the drain either, and its zero comes three core edges after the
  // port's last change.
  always_comb begin
    if (!first_step) begin
      a_port_moves_in_run :
      assert (!port_enable || flush_state_now == RUN || flush_state_now == DRAIN);
      a_port_closed :
      assert (!port_enable || flush_state_now != DRAIN || drain_edges_now < CLOSING);
      a_core_moves_after_zero :
      assert (!core_run || flush_state_now == RUN || flush_state_now == CORE_ZEROED);
      a_port_zero_in_flush : assert (!port_zero || flush_state_now != RUN);
      a_core_zero_in_flush :
      assert (!core_zero || (flush_state_now != RUN && flush_state_now != DRAIN));
      // A zero after the port side's last one changes no pointer, and the port side can still
      // repeat one while the core side runs, seeing the S of a reset that joined the flush late
      a_core_run_port_zero : assert (!(core_run && port_zero && port_moved));
      a_port_run_core_zero : assert (!(port_run && port_rst_n && core_zero));
      a_port_reset_no_zero : assert (port_rst_n || !port_zero);
      if (port_move) begin
        a_port_run_settled : assert (port_edges == SETTLED);
      end
      if (port_edge && port_ticked && !port_rst_n_past) begin
        a_port_reset_done_held : assert (u_flush.port_state.done == done_past);
      end
      if (core_edge && core_ticked) begin
        a_request_one_step : assert ($countones(u_flush.core_state.request ^ request_past) <= 1);
        a_grant_one_step : assert ($countones(u_flush.core_state.grant ^ grant_past) <= 1);
      end
      if (port_edge && port_ticked) begin
        a_done_one_step : assert ($countones(u_flush.port_state.done ^ done_past) <= 1);
      end
      if (core_zeroed) begin
        a_core_zero_settled :
        assert (core_edges == SETTLED
            && (flush_state == PORT_ZEROED || flush_state == CORE_ZEROED));
      end
    end
  end

endmodule
