// Segment walker of the message unpacker.
// Released beats wait in a small FIFO, and each is rebuilt into a window of eight dwords
// (flit dwords 8b-2 to 8b+5, so two bytes come from the previous beat). Following the flit's
// plan, we cut each window into at most two pieces per cycle, each a run of one segment's
// dwords, and stay on the window for another cycle when it holds more boundaries, or when two
// consecutive segments belong to the same class.
module um_segment_walker
  import um_pkg::*;
  import um_unpack_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // Beats from the release port
    input  logic                        beat_push,
    input  logic       [BEAT_WIDTH-1:0] beat_data,
    input  logic                        beat_last,
    output logic       [           2:0] beat_count,
    // Plan of the flit at the head
    input  flit_plan_t                  plan,
    input  logic                        plan_valid,
    output logic                        plan_pop,
    input  logic                        stopped,
    // Pieces to the router
    output logic                        out_valid,
    output logic       [BEAT_WIDTH-1:0] out_window,
    output piece_t                      out_piece_a,
    output piece_t                      out_piece_b,
    output logic                        out_malformed,
    output logic                        out_no_message,
    input  logic                        accept_all,
    input  logic                        accept_a_only,
    output logic                        idle
);

  localparam int unsigned BEAT_FIFO_DEPTH = 4;
  localparam int unsigned POSITION_WIDTH = WINDOW_POSITION_WIDTH;
  localparam int unsigned CARRY_BITS = 16;

  typedef struct packed {
    logic                  last;
    logic [BEAT_WIDTH-1:0] data;
  } beat_entry_t;

  beat_entry_t                           beat_head;
  logic                                  beat_valid;
  logic                                  beat_pop;

  logic        [   BEAT_INDEX_WIDTH-1:0] beat_index;
  logic        [SEGMENT_INDEX_WIDTH-1:0] segment_index;
  logic        [     POSITION_WIDTH-1:0] position;
  logic        [         CARRY_BITS-1:0] carried_bytes;
  logic                                  flit_started;
  logic                                  flit_discard;

  logic                                  out_ready;
  logic                                  go;
  logic                                  discard_now;
  logic                                  report_error;
  segment_t                              segment_a;
  segment_t                              segment_b;
  logic        [     POSITION_WIDTH-1:0] window_end;
  logic                                  closes_a;
  logic                                  closes_b;
  logic                                  room_for_b;
  logic                                  take_b;
  logic        [     POSITION_WIDTH-1:0] end_a;
  logic        [     POSITION_WIDTH-1:0] end_b;
  logic                                  window_done;
  logic                                  flit_done;
  logic        [     POSITION_WIDTH-1:0] next_position;
  piece_t                                piece_a;
  piece_t                                piece_b;
  logic                                  load_output;

  um_unpack_fifo #(
      .WIDTH($bits(beat_entry_t)),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beat_fifo (
      .clk,
      .rst_n,
      .push_valid({1'b0, beat_push}),
      .push_data({beat_entry_t'({beat_last, beat_data}), beat_entry_t'({beat_last, beat_data})}),
      .pop(beat_pop),
      .head(beat_head),
      .not_empty(beat_valid),
      .count(beat_count)
  );

  assign out_ready = !out_valid || accept_all;
  assign go = beat_valid && plan_valid && out_ready;

  // Whole flit dropped after an error
  assign report_error = !flit_started && (plan.malformed || plan.no_message) && !stopped;
  assign discard_now = stopped ||
      (flit_started ? flit_discard : (plan.malformed || plan.no_message));

  // Window bounds and the two segments in reach
  assign segment_a = plan.segments[segment_index];
  assign segment_b = plan.segments[segment_index+SEGMENT_INDEX_WIDTH'(1)];
  assign window_end = beat_head.last ? plan.data_end : {beat_index, SLOT_WIDTH'(ROW_DWORDS - 1)};

  assign closes_a = segment_a.last_position <= window_end;
  assign end_a = closes_a ? segment_a.last_position : window_end;
  assign room_for_b = closes_a && segment_a.last_position < window_end;
  assign take_b = room_for_b &&
      (segment_a.discard || segment_b.discard || segment_a.msg_class != segment_b.msg_class);
  assign closes_b = segment_b.last_position <= window_end;
  assign end_b = closes_b ? segment_b.last_position : window_end;

  always_comb begin
    if (discard_now || !room_for_b) begin
      window_done = 1'b1;
    end else if (!take_b) begin
      window_done = 1'b0;
    end else begin
      window_done = !closes_b || segment_b.last_position == window_end;
    end
  end

  always_comb begin
    if (window_done) begin
      next_position = window_end + POSITION_WIDTH'(1);
    end else if (take_b) begin
      next_position = segment_b.last_position + POSITION_WIDTH'(1);
    end else begin
      next_position = segment_a.last_position + POSITION_WIDTH'(1);
    end
  end

  assign flit_done = window_done && beat_head.last;
  assign beat_pop  = go && window_done;
  assign plan_pop  = go && flit_done;

  // Pieces
  always_comb begin
    piece_a.valid = !discard_now && !segment_a.discard;
    piece_a.msg_class = segment_a.msg_class;
    piece_a.first_slot = position[SLOT_WIDTH-1:0];
    piece_a.length = PIECE_LENGTH_WIDTH'(end_a - position) + PIECE_LENGTH_WIDTH'(1);
    piece_a.close = closes_a ? segment_a.close : CLOSE_NONE;

    piece_b.valid = !discard_now && take_b && !segment_b.discard;
    piece_b.msg_class = segment_b.msg_class;
    piece_b.first_slot = SLOT_WIDTH'(segment_a.last_position + POSITION_WIDTH'(1));
    piece_b.length = PIECE_LENGTH_WIDTH'(end_b - segment_a.last_position);
    piece_b.close = closes_b ? segment_b.close : CLOSE_NONE;
  end

  // Walk state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index <= '0;
      segment_index <= '0;
      position <= POSITION_WIDTH'(WINDOW_OFFSET);
      flit_started <= 1'b0;
      flit_discard <= 1'b0;
    end else if (go) begin
      if (!flit_started) begin
        flit_discard <= plan.malformed || plan.no_message;
      end
      if (flit_done) begin
        beat_index <= '0;
        segment_index <= '0;
        position <= POSITION_WIDTH'(WINDOW_OFFSET);
        flit_started <= 1'b0;
      end else begin
        flit_started <= 1'b1;
        if (window_done) begin
          beat_index <= beat_index + BEAT_INDEX_WIDTH'(1);
        end
        if (!discard_now) begin
          segment_index <= segment_index + SEGMENT_INDEX_WIDTH'(closes_a) +
              SEGMENT_INDEX_WIDTH'(take_b && closes_b);
        end
        position <= next_position;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_pop) begin
      carried_bytes <= beat_head.data[BEAT_WIDTH-1-:CARRY_BITS];
    end
  end

  // Output register
  assign load_output = go && (piece_a.valid || piece_b.valid || report_error);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_piece_a <= '0;
      out_piece_b <= '0;
      out_malformed <= 1'b0;
      out_no_message <= 1'b0;
    end else if (load_output) begin
      out_valid <= 1'b1;
      out_piece_a <= piece_a;
      out_piece_b <= piece_b;
      out_malformed <= report_error && plan.malformed;
      out_no_message <= report_error && !plan.malformed;
    end else if (accept_all) begin
      out_valid <= 1'b0;
    end else if (accept_a_only) begin
      out_piece_a.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_output) begin
      out_window <= {beat_head.data[BEAT_WIDTH-CARRY_BITS-1:0], carried_bytes};
    end
  end

  assign idle = !flit_started && !out_valid && !beat_valid;

endmodule
