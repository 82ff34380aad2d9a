// Segment walker of the message unpacker.
// Released beats wait in a small FIFO, and each is rebuilt into a window of eight dwords
// (flit dwords 8b-2 to 8b+5, so two bytes come from the previous beat). Following the flit's
// plan, we cut each window into at most two pieces per cycle, whatever their classes, and stay on
// the window for another cycle when it holds more segments. A pause followed by a segment of its
// own class is one run of the same message, so the two segments leave as one piece. Each 16-bit
// group gets its parity as the beat is taken, and the parity moves with its group through the
// FIFO and the window.
module um_segment_walker
  import um_pkg::*;
  import um_unpack_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // Beats from the release port
    input  logic                               beat_push,
    input  logic       [       BEAT_WIDTH-1:0] beat_data,
    output logic       [                  2:0] beat_count,
    // Plan of the flit at the head
    input  flit_plan_t                         plan,
    input  logic                               plan_valid,
    output logic                               plan_pop,
    input  logic                               stopped,
    input  logic                               drop_flit,
    // Pieces to the router
    output logic                               out_valid,
    output logic       [       BEAT_WIDTH-1:0] out_window,
    output logic       [BEAT_PARITY_WIDTH-1:0] out_window_parity,
    output piece_t                             out_piece_a,
    output piece_t                             out_piece_b,
    output logic                               out_malformed,
    output logic                               out_no_message,
    output logic       [   FLIT_TAG_WIDTH-1:0] out_flit_tag,
    output logic       [   FLIT_TAG_WIDTH-1:0] oldest_flit_tag,
    input  logic                               accept_all,
    input  logic                               accept_a_only,
    output logic                               drained
);

  localparam int unsigned BEAT_FIFO_DEPTH = 4;
  localparam int unsigned POSITION_WIDTH = WINDOW_POSITION_WIDTH;
  localparam int unsigned CARRY_BITS = PARITY_GROUP_WIDTH;

  typedef struct packed {
    logic [BEAT_PARITY_WIDTH-1:0] parity;
    logic [BEAT_WIDTH-1:0]        data;
  } checked_beat_t;

  typedef struct packed {
    logic [FLIT_TAG_WIDTH-1:0]      flit_tag;
    logic [BEAT_INDEX_WIDTH-1:0]    beat_index;
    logic [SEGMENT_INDEX_WIDTH-1:0] segment_index;
    logic [POSITION_WIDTH-1:0]      position;
    logic                           flit_started;
    logic                           flit_discard;
  } walk_t;

  localparam walk_t WALK_RESET = '{
      flit_tag: '0,
      beat_index: '0,
      segment_index: '0,
      position: POSITION_WIDTH'(WINDOW_OFFSET),
      flit_started: 1'b0,
      flit_discard: 1'b0
  };

  typedef struct packed {
    logic [FLIT_TAG_WIDTH-1:0] flit_tag;
    logic valid;
    piece_t piece_a;
    piece_t piece_b;
    logic malformed;
    logic no_message;
  } output_t;

  walk_t                                   walk;
  walk_t                                   walk_next;
  output_t                                 output_q;
  output_t                                 output_next;
  checked_beat_t                           beat_in;
  checked_beat_t                           beat_fifo_head;
  logic          [         BEAT_WIDTH-1:0] beat_head;
  logic          [  BEAT_PARITY_WIDTH-1:0] beat_head_parity;
  logic                                    last_beat;
  logic                                    beat_valid;
  logic                                    beat_pop;

  logic          [   BEAT_INDEX_WIDTH-1:0] beat_index;
  logic          [SEGMENT_INDEX_WIDTH-1:0] segment_index;
  logic          [     POSITION_WIDTH-1:0] position;
  logic          [         CARRY_BITS-1:0] carried_bytes;
  logic                                    carried_parity;
  logic                                    flit_started;
  logic                                    flit_discard;

  logic                                    out_ready;
  logic                                    go;
  logic                                    discard_now;
  logic                                    report_error;
  segment_t                                segment_a;
  segment_t                                segment_b;
  logic          [     POSITION_WIDTH-1:0] window_end;
  logic                                    closes_a;
  logic                                    closes_b;
  logic                                    take_b;
  logic                                    merge;
  logic          [     POSITION_WIDTH-1:0] end_a;
  logic          [     POSITION_WIDTH-1:0] end_b;
  logic          [     POSITION_WIDTH-1:0] end_first;
  logic                                    window_done;
  logic                                    flit_done;
  logic          [     POSITION_WIDTH-1:0] next_position;
  piece_t                                  piece_a;
  piece_t                                  piece_b;
  logic                                    load_output;

  // Parity where the release check sees the same bytes
  always_comb begin
    beat_in.data = beat_data;
    for (int group = 0; group < BEAT_PARITY_WIDTH; group++) begin
      beat_in.parity[group] = ^beat_data[group*PARITY_GROUP_WIDTH+:PARITY_GROUP_WIDTH];
    end
  end

  um_unpack_fifo #(
      .WIDTH($bits(checked_beat_t)),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beat_fifo (
      .clk,
      .rst_n,
      .push_valid({1'b0, beat_push}),
      .push_data({beat_in, beat_in}),
      .pop(beat_pop),
      .head(beat_fifo_head),
      .not_empty(beat_valid),
      .count(beat_count)
  );

  assign beat_head = beat_fifo_head.data;
  assign beat_head_parity = beat_fifo_head.parity;

  assign out_ready = !out_valid || accept_all;
  assign go = beat_valid && plan_valid && out_ready;

  // Whole flit dropped after an error
  assign report_error = !flit_started && (plan.malformed || plan.no_message) && !stopped;
  assign discard_now = stopped ||
      (flit_started ? flit_discard : (plan.malformed || plan.no_message));

  // Window bounds and the two segments in reach
  assign segment_a = plan.segments[segment_index];
  assign segment_b = plan.segments[segment_index+SEGMENT_INDEX_WIDTH'(1)];

  // Payload flits are always 8 beats, so the voted beat index marks the last one. A last flag
  // kept with each beat in the FIFO would pair every later flit with the wrong plan after an upset.
  assign last_beat = beat_index == BEAT_INDEX_WIDTH'(BEATS_PER_FLIT - 1);
  assign window_end = last_beat ? plan.data_end : {beat_index, SLOT_WIDTH'(ROW_DWORDS - 1)};

  assign closes_a = segment_a.last_position <= window_end;
  assign end_a = closes_a ? segment_a.last_position : window_end;
  assign take_b = closes_a && segment_a.last_position < window_end;
  assign closes_b = segment_b.last_position <= window_end;
  assign end_b = closes_b ? segment_b.last_position : window_end;

  assign window_done = discard_now || !take_b || !closes_b || segment_b.last_position == window_end;
  assign next_position = (window_done ? window_end : segment_b.last_position) + POSITION_WIDTH'(1);

  // Paused message continued by its own class
  assign merge = take_b && segment_a.close == CLOSE_PAUSE && !segment_b.discard &&
      segment_a.msg_class == segment_b.msg_class;
  assign end_first = merge ? end_b : end_a;

  assign flit_done = window_done && last_beat;
  assign beat_pop = go && window_done;
  assign plan_pop = (go && flit_done) || (drop_flit && plan_valid);

  // Pieces
  always_comb begin
    piece_a.valid = !discard_now && !segment_a.discard;
    piece_a.msg_class = segment_a.msg_class;
    piece_a.first_slot = position[SLOT_WIDTH-1:0];
    piece_a.length = PIECE_LENGTH_WIDTH'(end_first - position) + PIECE_LENGTH_WIDTH'(1);
    if (merge) begin
      piece_a.close = closes_b ? segment_b.close : CLOSE_NONE;
    end else begin
      piece_a.close = closes_a ? segment_a.close : CLOSE_NONE;
    end

    piece_b.valid = !discard_now && take_b && !segment_b.discard && !merge;
    piece_b.msg_class = segment_b.msg_class;
    piece_b.first_slot = SLOT_WIDTH'(segment_a.last_position + POSITION_WIDTH'(1));
    piece_b.length = PIECE_LENGTH_WIDTH'(end_b - segment_a.last_position);
    piece_b.close = closes_b ? segment_b.close : CLOSE_NONE;
  end

  // Walk state
  // The walk state and the output register below say where each piece lands, so an upset in
  // them would corrupt a delivered message. Both sit in vote registers.
  always_comb begin
    walk_next = walk;
    if (drop_flit) begin
      walk_next = WALK_RESET;
    end else if (go) begin
      if (!flit_started) begin
        walk_next.flit_discard = plan.malformed || plan.no_message;
      end
      if (flit_done) begin
        walk_next.beat_index = '0;
        walk_next.segment_index = '0;
        walk_next.position = POSITION_WIDTH'(WINDOW_OFFSET);
        walk_next.flit_started = 1'b0;
        walk_next.flit_tag = walk.flit_tag + FLIT_TAG_WIDTH'(1);
      end else begin
        walk_next.flit_started = 1'b1;
        if (window_done) begin
          walk_next.beat_index = beat_index + BEAT_INDEX_WIDTH'(1);
        end
        if (!discard_now) begin
          walk_next.segment_index = segment_index + SEGMENT_INDEX_WIDTH'(closes_a) +
              SEGMENT_INDEX_WIDTH'(take_b && closes_b);
        end
        walk_next.position = next_position;
      end
    end
  end

  um_vote_reg #(
      .WIDTH($bits(walk_t)),
      .RESET_VALUE(WALK_RESET)
  ) u_walk (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (walk_next),
      .q   (walk)
  );

  assign beat_index    = walk.beat_index;
  assign segment_index = walk.segment_index;
  assign position      = walk.position;
  assign flit_started  = walk.flit_started;
  assign flit_discard  = walk.flit_discard;

  // Carried bytes
  // They fill half of window dword 0, which a row can take past its message's end. We reset
  // them so that this dword's parity holds in the first window after reset too.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carried_bytes  <= '0;
      carried_parity <= 1'b0;
    end else if (beat_pop) begin
      carried_bytes  <= beat_head[BEAT_WIDTH-1-:CARRY_BITS];
      carried_parity <= beat_head_parity[BEAT_PARITY_WIDTH-1];
    end
  end

  // Output register
  assign load_output = go && (piece_a.valid || piece_b.valid || report_error);

  always_comb begin
    output_next = output_q;
    if (load_output) begin
      output_next.valid = 1'b1;
      output_next.piece_a = piece_a;
      output_next.piece_b = piece_b;
      output_next.malformed = report_error && plan.malformed;
      output_next.no_message = report_error && !plan.malformed;
      output_next.flit_tag = walk.flit_tag;
    end else if (accept_all) begin
      output_next.valid = 1'b0;
    end else if (accept_a_only) begin
      output_next.piece_a.valid = 1'b0;
    end
  end

  um_vote_reg #(
      .WIDTH($bits(output_t))
  ) u_output (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (output_next),
      .q   (output_q)
  );

  assign out_valid      = output_q.valid;
  assign out_piece_a    = output_q.piece_a;
  assign out_piece_b    = output_q.piece_b;
  assign out_malformed  = output_q.malformed;
  assign out_no_message = output_q.no_message;
  assign out_flit_tag   = output_q.flit_tag;

  always_ff @(posedge clk) begin
    if (load_output) begin
      out_window <= {beat_head[BEAT_WIDTH-CARRY_BITS-1:0], carried_bytes};
      out_window_parity <= {beat_head_parity[BEAT_PARITY_WIDTH-2:0], carried_parity};
    end
  end

  assign drained = !out_valid && !beat_valid;

  // Oldest flit not yet finished
  assign oldest_flit_tag = output_q.valid ? output_q.flit_tag : walk.flit_tag;

endmodule
