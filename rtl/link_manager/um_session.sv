// Session flag, its confirmation and the session end. A session starts at
// link-up and is confirmed by the first good idle or payload flit. It ends on
// a restart (in lock, before training goes on) or in exchange when the far
// end shows no session while this side has one. The end is given only while
// the hold buffer is empty and the receive pipeline has drained.
module um_session
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input link_state_e state,
    input logic        rx_enable,
    input logic        restart,
    input logic        going_up,
    input logic        good_traffic,
    input logic        hold_empty,

    input logic far_valid,
    input logic far_session,

    output logic session,
    output logic confirmed,
    output logic restart_pending,
    output logic exchange_go,
    output logic session_end,
    output logic session_end_event
);

  // Flits still in the receive pipeline when rx_enable falls may reach the
  // hold buffer a few cycles later, so the end waits this many cycles.
  localparam int unsigned DRAIN_CYCLES = 31;
  localparam int unsigned DRAIN_WIDTH = $clog2(DRAIN_CYCLES + 1);

  logic [DRAIN_WIDTH-1:0] drain_count;
  logic                   drained;
  logic                   restart_end;
  logic                   far_reset_end;
  logic                   session_next;
  logic                   confirmed_next;
  logic                   restart_pending_next;
  logic [            2:0] flags;

  // A count flipped toward its end would end the session before the receive path has drained
  um_vote_reg #(
      .WIDTH(DRAIN_WIDTH)
  ) u_drain_vote (
      .clk,
      .rst_n,
      .load(rx_enable || !drained),
      .d(rx_enable ? '0 : drain_count + DRAIN_WIDTH'(1)),
      .q(drain_count)
  );

  always_comb begin
    drained = drain_count == DRAIN_WIDTH'(DRAIN_CYCLES);
    restart_end = restart_pending && state == LINK_LOCK;
    far_reset_end = state == LINK_EXCHANGE && far_valid && session && !far_session
        && !restart_pending;
    session_end = (restart_end || far_reset_end) && drained && hold_empty;
    session_end_event = session_end && session;

    // Equal flags go on. A side without a session waits while the far end
    // has one, and a side with one ends it first.
    exchange_go = far_valid && session == far_session && !restart_pending;
  end

  // Flags
  always_comb begin
    session_next         = session;
    confirmed_next       = confirmed;
    restart_pending_next = restart_pending || restart;
    if (session_end) begin
      session_next         = 1'b0;
      confirmed_next       = 1'b0;
      restart_pending_next = 1'b0;
    end else begin
      if (going_up) begin
        session_next = 1'b1;
      end
      if (good_traffic && (going_up || (state == LINK_UP && session))) begin
        confirmed_next = 1'b1;
      end
    end
  end

  um_vote_reg #(
      .WIDTH(3)
  ) u_flags_vote (
      .clk,
      .rst_n,
      .load(1'b1),
      .d({session_next, confirmed_next, restart_pending_next}),
      .q(flags)
  );

  assign {session, confirmed, restart_pending} = flags;

endmodule
