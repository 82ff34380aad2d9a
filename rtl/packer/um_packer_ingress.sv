// Ingress of one message class: AXI4-Stream checks and a two-beat skid buffer.
// Each beat is annotated with its dword count and whether it closes its message
// (by TLAST or by an abort), so the arbiter never looks at TKEEP. A first beat is
// taken only with 16 rows of credit, one row is consumed per beat kept, and beats
// of a dropped or aborted message are discarded up to TLAST.
module um_packer_ingress
  import um_pkg::*;
  import um_packer_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             accept,
    input  logic                                             flush,
    // AXI4-Stream sink
    input  logic                                             s_tvalid,
    output logic                                             s_tready,
    input  logic       [     BEAT_WIDTH-1:0]                 s_tdata,
    input  logic       [     KEEP_WIDTH-1:0]                 s_tkeep,
    input  logic                                             s_tlast,
    // Credit
    input  logic       [ROW_COUNT_WIDTH-1:0]                 rows_available,
    output logic                                             row_consume,
    // Skid entries to the arbiter, entry 0 is the head
    output logic       [                1:0]                 entry_valid,
    output beat_info_t [                1:0]                 entry_info,
    output logic       [                1:0][BEAT_WIDTH-1:0] entry_data,
    input  logic       [                1:0]                 pop_count,
    // Events
    output logic                                             drop_event,
    output logic                                             abort_event,
    output logic                                             message_taken,
    output logic                                             message_cancelled
);

  localparam int unsigned BEAT_COUNT_WIDTH = $clog2(MAX_MESSAGE_BEATS);

  logic                               in_message_q;
  logic                               draining_q;
  logic       [ BEAT_COUNT_WIDTH-1:0] beat_count_q;
  logic                               consume_q;
  logic       [                  1:0] count_q;

  logic                               take;
  logic                               first_beat;
  logic                               keep_prefix;
  logic       [DWORD_COUNT_WIDTH-1:0] prefix_dwords;
  logic       [                  5:0] kept_bytes;
  logic                               too_short;
  logic                               push;
  beat_info_t                         push_info;
  logic                               in_message_d;
  logic                               draining_d;
  logic       [ BEAT_COUNT_WIDTH-1:0] beat_count_d;
  logic       [                  1:0] count_after_pop;
  logic       [                  1:0] count_d;
  logic       [  ROW_COUNT_WIDTH+1:0] rows_committed;
  logic                               rows_ok;

  // Ready depends on registered state and the credit input only, never on TVALID
  assign s_tready = rst_n & accept & (draining_q | (count_q <= 2'd1 & (in_message_q | rows_ok)));
  assign take = s_tvalid & s_tready;
  assign first_beat = ~in_message_q;
  assign row_consume = consume_q;

  // TKEEP: a run of whole dwords from byte 0
  always_comb begin
    keep_prefix   = 1'b0;
    prefix_dwords = '0;
    for (int unsigned d = 1; d <= BEAT_DWORDS; d++) begin
      if (s_tkeep == KEEP_WIDTH'((64'(1) << (4 * d)) - 1)) begin
        keep_prefix   = 1'b1;
        prefix_dwords = DWORD_COUNT_WIDTH'(d);
      end
    end
  end

  always_comb begin
    kept_bytes = '0;
    for (int unsigned b = 0; b < KEEP_WIDTH; b++) begin
      kept_bytes = kept_bytes + 6'(s_tkeep[b]);
    end
  end

  assign too_short = kept_bytes < 6'(MIN_MESSAGE_DWORDS * 4);

  // Beat checks
  always_comb begin
    push              = 1'b0;
    push_info         = '{last: 1'b0, aborted: 1'b0, dwords: DWORD_COUNT_WIDTH'(BEAT_DWORDS)};
    in_message_d      = in_message_q;
    draining_d        = draining_q;
    beat_count_d      = beat_count_q;
    drop_event        = 1'b0;
    abort_event       = 1'b0;
    message_taken     = 1'b0;
    message_cancelled = 1'b0;

    if (take) begin
      if (draining_q) begin
        if (s_tlast) begin
          draining_d   = 1'b0;
          in_message_d = 1'b0;
        end
      end else if (s_tlast && first_beat && too_short) begin
        drop_event = 1'b1;
      end else if (s_tlast) begin
        push              = 1'b1;
        push_info.last    = 1'b1;
        push_info.aborted = ~keep_prefix;
        push_info.dwords  = keep_prefix ? prefix_dwords : DWORD_COUNT_WIDTH'(BEAT_DWORDS);
        in_message_d      = 1'b0;
        beat_count_d      = '0;
      end else if (s_tkeep != '1 || beat_count_q == BEAT_COUNT_WIDTH'(MAX_MESSAGE_BEATS - 1)) begin
        // The beat that breaks the rules closes the message as its abort carrier
        push              = 1'b1;
        push_info.last    = 1'b1;
        push_info.aborted = 1'b1;
        in_message_d      = 1'b1;
        draining_d        = 1'b1;
        beat_count_d      = '0;
      end else begin
        push         = 1'b1;
        in_message_d = 1'b1;
        beat_count_d = beat_count_q + 1'b1;
      end
      abort_event       = push & push_info.aborted;
      message_taken     = push & first_beat & ~push_info.aborted;
      message_cancelled = push & ~first_beat & push_info.aborted;
    end

    // A session end discards the rest of a message the source is still sending
    if (flush && in_message_d && !draining_d) begin
      draining_d   = 1'b1;
      beat_count_d = '0;
    end
  end

  // Skid buffer
  assign count_after_pop = count_q - pop_count;
  assign count_d = flush ? 2'd0 : count_after_pop + 2'(push);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      entry_valid <= '0;
    end else begin
      if (pop_count == 2'd1) begin
        entry_valid[0] <= entry_valid[1];
        entry_info[0]  <= entry_info[1];
        entry_data[0]  <= entry_data[1];
        entry_valid[1] <= 1'b0;
      end else if (pop_count == 2'd2) begin
        entry_valid <= '0;
      end
      if (push) begin
        entry_valid[count_after_pop[0]] <= 1'b1;
        entry_info[count_after_pop[0]]  <= push_info;
        entry_data[count_after_pop[0]]  <= s_tdata;
      end
    end
  end

  // Rows left once the beat reported in this cycle is counted
  assign rows_committed = (ROW_COUNT_WIDTH + 2)'(rows_available)
      - (ROW_COUNT_WIDTH + 2)'(consume_q);
  assign rows_ok = ~rows_committed[ROW_COUNT_WIDTH+1]
      && rows_committed >= (ROW_COUNT_WIDTH + 2)'(START_CREDIT_ROWS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_message_q <= 1'b0;
      draining_q   <= 1'b0;
      beat_count_q <= '0;
      consume_q    <= 1'b0;
      count_q      <= '0;
    end else begin
      in_message_q <= in_message_d;
      draining_q   <= draining_d;
      beat_count_q <= beat_count_d;
      consume_q    <= push & ~flush;
      count_q      <= count_d;
    end
  end

endmodule
