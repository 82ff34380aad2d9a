// Far-end parameter blocks, used only once two consecutive blocks agree.
// Outside up, a block whose state is not exchange, check or up breaks the
// chain for the lane mask, session flag and expected number, which are taken
// together from one agreeing pair. The state and ready bit come from any two
// consecutive blocks, so a far end that fell back to lock is seen in check.
// They are forgotten on entering check, because a far end that locked late
// can complete our exchange one period after its lock blocks last agreed.
// The fields that can end the session or move the go-back are voted.
module um_param_filter
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         param_valid,
    input param_block_t param,
    input logic         require_usable,
    input logic         clear,
    input logic         clear_state,

    output logic                        exchange_valid,
    output logic        [NUM_LANES-1:0] far_lane_good,
    output logic                        far_session,
    output logic        [SEQ_WIDTH-1:0] far_expected_seq,
    output logic                        far_state_valid,
    output link_state_e                 far_state,
    output logic                        far_ready_valid,
    output logic                        far_ready
);

  localparam int unsigned STATE_BITS = $bits(link_state_e);

  // The reserved bits are kept but never compared
  /* verilator lint_off UNUSEDSIGNAL */
  param_block_t                 previous;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         previous_valid;
  link_state_e                  previous_state;
  logic                         previous_ready;
  logic                         previous_any_valid;
  logic                         usable;
  logic                         keep;
  logic                         exchange_agree;
  logic                         exchange_load;
  logic         [SEQ_WIDTH+1:0] far_votes;
  logic                         state_forget;
  logic                         state_load;
  logic         [ STATE_BITS:0] far_state_votes;

  always_comb begin
    usable = param.state inside {LINK_EXCHANGE, LINK_CHECK, LINK_UP};
    keep = !require_usable || usable;
    exchange_agree = previous_valid
        && previous.lane_good == param.lane_good
        && previous.session == param.session
        && previous.expected_seq == param.expected_seq;
  end

  // Last kept block
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      previous_valid <= 1'b0;
      previous       <= '0;
    end else if (param_valid) begin
      previous_valid <= keep;
      if (keep) begin
        previous <= param;
      end
    end
  end

  // Lane mask, session and expected number
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      far_lane_good <= '0;
    end else if (param_valid && keep && exchange_agree) begin
      far_lane_good <= param.lane_good;
    end
  end

  // A flipped valid or session flag in exchange can end the session, and a flipped number moves
  // the go-back at link-up, so these three are voted. A wrong lane mask only fails the check or
  // holds the exchange until the next agreeing pair.
  always_comb begin
    exchange_load = clear || (param_valid && keep && exchange_agree);
  end

  um_vote_reg #(
      .WIDTH(SEQ_WIDTH + 2)
  ) u_far_vote (
      .clk,
      .rst_n,
      .load(exchange_load),
      .d(clear ? '0 : {1'b1, param.session, param.expected_seq}),
      .q(far_votes)
  );

  assign {exchange_valid, far_session, far_expected_seq} = far_votes;

  // Last block of any state
  always_ff @(posedge clk) begin
    if (!rst_n || clear || clear_state) begin
      previous_any_valid <= 1'b0;
      previous_state     <= LINK_DISABLED;
      previous_ready     <= 1'b0;
    end else if (param_valid) begin
      previous_any_valid <= 1'b1;
      previous_state     <= param.state;
      previous_ready     <= param.ready;
    end
  end

  // State and ready
  // A far state flipped to lock while up would start a retrain, so the state is voted. The ready
  // bit is read only in check and stays single.
  always_comb begin
    state_forget = clear || clear_state;
    state_load = state_forget || (param_valid && previous_any_valid
        && previous_state == param.state);
  end

  um_vote_reg #(
      .WIDTH(STATE_BITS + 1),
      .RESET_VALUE({1'b0, LINK_DISABLED})
  ) u_far_state_vote (
      .clk,
      .rst_n,
      .load(state_load),
      .d(state_forget ? {1'b0, LINK_DISABLED} : {1'b1, param.state}),
      .q(far_state_votes)
  );

  assign far_state_valid = far_state_votes[STATE_BITS];
  assign far_state = link_state_e'(far_state_votes[STATE_BITS-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n || clear || clear_state) begin
      far_ready_valid <= 1'b0;
      far_ready       <= 1'b0;
    end else if (param_valid && previous_any_valid && previous_ready == param.ready) begin
      far_ready_valid <= 1'b1;
      far_ready       <= param.ready;
    end
  end

endmodule
