// A core reset flushes one message-port crossing by stepping the request phase R away from the
// grant G and from the done phase D that the port side answers with. The port side zeroes its state
// and steps D up to R, the core side then zeroes its own and runs again once G has stepped up to R,
// and the port side runs again once it has seen all three phases agree twice. Every phase and the
// start flag S is kept in three copies, each crossing through its own synchronizer and voted after
// it.
module um_port_flush (
    input  logic clk,
    input  logic rst_n,
    output logic core_pending,
    output logic core_zero,
    output logic core_run,
    input  logic port_clk,
    input  logic port_rst_n,
    output logic port_pending,
    output logic port_zero,
    output logic port_run
);

  localparam int unsigned COPIES = 3;
  localparam int unsigned PHASE_WIDTH = 2;

  // Phases run through the Gray sequence 00, 01, 11, 10
  typedef logic [PHASE_WIDTH-1:0] phase_t;

  typedef struct packed {
    logic   starting;
    phase_t request;
    phase_t grant;
    logic   answered;
    logic   zeroed;
  } core_state_t;

  typedef struct packed {
    phase_t done;
    logic   zeroed;
    logic   agreed;
  } port_state_t;

  function automatic phase_t next_phase(input phase_t phase);
    return {phase[0], !phase[1]};
  endfunction

  function automatic core_state_t core_majority(input core_state_t first, input core_state_t second,
                                                input core_state_t third);
    return (first & second) | (first & third) | (second & third);
  endfunction

  function automatic port_state_t port_majority(input port_state_t first, input port_state_t second,
                                                input port_state_t third);
    return (first & second) | (first & third) | (second & third);
  endfunction

  function automatic phase_t phase_majority(input phase_t first, input phase_t second,
                                            input phase_t third);
    return (first & second) | (first & third) | (second & third);
  endfunction

  // The copies are packed arrays so that synthesis does not take them for memories, and make
  // synth marks them keep, as it does the pointer copies of um_async_fifo.
  core_state_t [COPIES-1:0] core_copy;
  core_state_t              core_state;
  core_state_t              core_next;
  phase_t      [COPIES-1:0] done_seen_copy;
  phase_t                   done_seen;
  logic                     answered;

  port_state_t [COPIES-1:0] port_copy;
  port_state_t              port_state;
  port_state_t              port_next;
  logic        [COPIES-1:0] starting_seen_copy;
  phase_t      [COPIES-1:0] request_seen_copy;
  phase_t      [COPIES-1:0] grant_seen_copy;
  logic                     starting_seen;
  phase_t                   request_seen;
  phase_t                   grant_seen;
  logic                     agreed;

  // Core side
  assign core_state = core_majority(core_copy[0], core_copy[1], core_copy[2]);
  assign done_seen = phase_majority(done_seen_copy[0], done_seen_copy[1], done_seen_copy[2]);
  assign answered = done_seen == core_state.request;

  assign core_pending = core_state.starting || core_state.request != core_state.grant;
  assign core_run = rst_n && !core_state.starting && core_state.request == core_state.grant;

  // The zero waits for a second view of D = R, because the zeroed port pointer behind that D can
  // reach the second synchronizer stage one cycle after D does.
  assign core_zero = rst_n && !core_state.starting && core_state.request != core_state.grant
      && answered && core_state.answered;

  // R and G keep their values through a reset, which only sets S. R steps away from G in the
  // reset and from the D it sees only after the reset, once that view is settled. S clears in the
  // first cycle after the reset in which R differs from both.
  always_comb begin
    core_next = core_state;
    core_next.answered = 1'b0;
    core_next.zeroed = 1'b0;
    if (!rst_n) begin
      core_next.starting = 1'b1;
      if (core_state.request == core_state.grant) begin
        core_next.request = next_phase(core_state.request);
      end
    end else if (core_state.starting) begin
      if (core_state.request == core_state.grant || answered) begin
        core_next.request = next_phase(core_state.request);
      end else begin
        core_next.starting = 1'b0;
      end
    end else if (core_state.request != core_state.grant) begin
      core_next.answered = answered;
      core_next.zeroed   = core_zero;

      // G moves one step per cycle from the cycle after the zero
      if (core_zero && core_state.zeroed) begin
        core_next.grant = next_phase(core_state.grant);
      end
    end
  end

  // Port side
  assign port_state = port_majority(port_copy[0], port_copy[1], port_copy[2]);
  assign starting_seen = (starting_seen_copy[0] & starting_seen_copy[1])
      | (starting_seen_copy[0] & starting_seen_copy[2])
      | (starting_seen_copy[1] & starting_seen_copy[2]);
  assign request_seen = phase_majority(
      request_seen_copy[0], request_seen_copy[1], request_seen_copy[2]
  );
  assign grant_seen = phase_majority(grant_seen_copy[0], grant_seen_copy[1], grant_seen_copy[2]);

  assign agreed = !starting_seen && request_seen == grant_seen && port_state.done == request_seen;
  assign port_pending = !agreed;

  // The run waits for a second view of G = D = R, because the core's zeroed pointer can reach the
  // second synchronizer stage one cycle after G does.
  assign port_run = agreed && port_state.agreed;

  // The port reset holds the flush logic, so nothing is zeroed and D stays
  assign port_zero = port_rst_n && (starting_seen || request_seen != port_state.done);

  always_comb begin
    port_next = port_state;
    port_next.agreed = agreed;
    port_next.zeroed = port_zero;

    // D moves one step per cycle from the cycle after the first zero, and not while S is seen,
    // because R may still step through G
    if (port_zero && port_state.zeroed && !starting_seen) begin
      port_next.done = next_phase(port_state.done);
    end
  end

  // Copies and crossings
  // Every copy takes the vote back in every cycle, so an upset is gone after one edge. Each copy
  // goes straight from its flop into its own synchronizer, which is never reset.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    always_ff @(posedge clk) begin
      core_copy[copy] <= core_next;
    end

    always_ff @(posedge port_clk) begin
      port_copy[copy] <= port_next;
    end

    um_sync #(
        .WIDTH(1)
    ) u_starting_sync (
        .clk(port_clk),
        .rst_n(1'b1),
        .async_in(core_copy[copy].starting),
        .sync_out(starting_seen_copy[copy])
    );

    um_sync #(
        .WIDTH(PHASE_WIDTH),
        .GRAY_CODED(1'b1)
    ) u_request_sync (
        .clk(port_clk),
        .rst_n(1'b1),
        .async_in(core_copy[copy].request),
        .sync_out(request_seen_copy[copy])
    );

    um_sync #(
        .WIDTH(PHASE_WIDTH),
        .GRAY_CODED(1'b1)
    ) u_grant_sync (
        .clk(port_clk),
        .rst_n(1'b1),
        .async_in(core_copy[copy].grant),
        .sync_out(grant_seen_copy[copy])
    );

    um_sync #(
        .WIDTH(PHASE_WIDTH),
        .GRAY_CODED(1'b1)
    ) u_done_sync (
        .clk(clk),
        .rst_n(1'b1),
        .async_in(port_copy[copy].done),
        .sync_out(done_seen_copy[copy])
    );
  end

endmodule
