// Record directory parser of the message unpacker.
// The directory arrives with the first beat of each payload flit. We check it against the
// decoding rules and turn it into a list of segments, each with its last window position,
// class and closing kind, that the segment walker follows while the flit's beats go by.
// Payload flits are 8 beats long, so the two pipeline stages here never hold two flits.
module um_directory_parser
  import um_pkg::*;
  import um_unpack_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                capture,
    input  logic       [RECORD_COUNT_WIDTH-1:0] record_count,
    input  directory_t                          directory,
    input  logic                                clear_open_segment,
    input  logic                                plan_pop,
    output flit_plan_t                          plan,
    output logic                                plan_valid,
    output logic       [                   2:0] plans_outstanding,
    output logic                                drained
);

  localparam int unsigned PLAN_WIDTH = $bits(flit_plan_t);
  localparam int unsigned PLAN_DEPTH = 2;
  localparam int unsigned CODE_WIDTH = 6;
  localparam logic [CODE_WIDTH-1:0] LAST_DWORD = CODE_WIDTH'(PAYLOAD_DWORDS - 1);

  typedef struct packed {
    logic                   capture_valid;
    logic                   classified_valid;
    logic                   open_segment;
    logic [CLASS_WIDTH-1:0] open_class;
  } control_t;

  control_t                                                 control;
  control_t                                                 control_next;

  // Stage 1: captured directory
  logic                                                     capture_valid;
  logic       [    RECORD_COUNT_WIDTH-1:0]                  captured_count;
  directory_t                                               captured_directory;

  // Record classes
  logic       [           MAX_RECORDS-1:0]                  present;
  logic       [           MAX_RECORDS-1:0]                  is_position;
  logic       [           MAX_RECORDS-1:0]                  is_reserved;
  logic       [           MAX_RECORDS-1:0]                  is_pause;
  logic       [           MAX_RECORDS-1:0]                  is_abort;
  logic       [           MAX_RECORDS-1:0]                  is_pad;
  logic       [           MAX_RECORDS-1:0]                  is_start;
  logic       [           MAX_RECORDS-1:0]                  record_error;
  logic       [            CODE_WIDTH-1:0]                  last_data_dword;
  logic       [      RECORD_COUNT_WIDTH:0]                  directory_dwords;
  logic       [           MAX_RECORDS-1:0][            3:0] position_index;
  logic       [           MAX_RECORDS-1:0]                  tail_closed;

  // Stage 2: classified directory
  logic                                                     classified_valid;
  logic       [           MAX_RECORDS-1:0]                  classified_position;
  logic       [           MAX_RECORDS-1:0][            3:0] classified_index;
  logic       [           MAX_RECORDS-1:0][ CODE_WIDTH-1:0] classified_code;
  logic       [           MAX_RECORDS-1:0][CLASS_WIDTH-1:0] classified_class;
  close_e     [           MAX_RECORDS-1:0]                  classified_close;
  logic                                                     classified_malformed;
  logic                                                     classified_start;
  logic       [           CLASS_WIDTH-1:0]                  classified_start_class;
  logic       [ WINDOW_POSITION_WIDTH-1:0]                  classified_data_end;
  logic                                                     classified_pad;
  logic                                                     classified_tail_closed;

  // Open segment left by the previous flit
  logic                                                     open_segment;
  logic       [           CLASS_WIDTH-1:0]                  open_class;

  // Compacted position records
  logic       [          MAX_SEGMENTS-1:0]                  closing_found;
  logic       [          MAX_SEGMENTS-1:0][ CODE_WIDTH-1:0] closing_code;
  logic       [          MAX_SEGMENTS-1:0][CLASS_WIDTH-1:0] closing_class;
  close_e     [          MAX_SEGMENTS-1:0]                  closing_close;
  logic       [           CLASS_WIDTH-1:0]                  first_class;
  logic       [           CLASS_WIDTH-1:0]                  tail_class;
  flit_plan_t                                               new_plan;
  logic       [$clog2(PLAN_DEPTH + 1)-1:0]                  plan_count;

  always_ff @(posedge clk) begin
    if (capture) begin
      captured_count <= record_count;
      captured_directory <= directory;
    end
  end

  // Record classes and the data area
  assign directory_dwords = ((RECORD_COUNT_WIDTH + 1)'(captured_count) + 5'd3) >> 2;
  assign last_data_dword  = LAST_DWORD - CODE_WIDTH'(directory_dwords);

  always_comb begin
    for (int r = 0; r < MAX_RECORDS; r++) begin
      present[r] = RECORD_COUNT_WIDTH'(r) < captured_count;
      is_position[r] = present[r] && captured_directory[r].code <= RECORD_POSITION_MAX;
      is_reserved[r] = present[r] && captured_directory[r].code == RECORD_RESERVED;
      is_pause[r] = present[r] && captured_directory[r].code == RECORD_PAUSE;
      is_abort[r] = present[r] && captured_directory[r].code == RECORD_ABORT;
      is_pad[r] = present[r] && captured_directory[r].code == RECORD_PAD;
      is_start[r] = present[r] && captured_directory[r].code == RECORD_START;
    end
  end

  // Rule checks, one per record
  always_comb begin
    for (int r = 0; r < MAX_RECORDS; r++) begin
      logic [CODE_WIDTH-1:0] code;
      logic                  previous_is_position;
      logic [CODE_WIDTH-1:0] previous_code;
      logic                  next_is_position;
      code = captured_directory[r].code;
      previous_is_position = 1'b0;
      previous_code = '0;
      if (r >= 1 && is_position[r-1]) begin
        previous_is_position = 1'b1;
        previous_code = captured_directory[r-1].code;
      end else if (r >= 2 && (is_pause[r-1] || is_abort[r-1]) && is_position[r-2]) begin
        previous_is_position = 1'b1;
        previous_code = captured_directory[r-2].code;
      end
      next_is_position = (r + 1 < MAX_RECORDS) ? is_position[r+1] : 1'b0;

      record_error[r]  = is_reserved[r];
      if (is_start[r] && r != 0) begin
        record_error[r] = 1'b1;
      end
      if ((is_pause[r] || is_abort[r]) && !next_is_position) begin
        record_error[r] = 1'b1;
      end
      if (is_pad[r] && (RECORD_COUNT_WIDTH'(r + 1) != captured_count || r == 0)) begin
        record_error[r] = 1'b1;
      end
      if (is_pad[r] && r >= 1 &&
          (!is_position[r-1] || captured_directory[r-1].code >= last_data_dword)) begin
        record_error[r] = 1'b1;
      end
      if (is_position[r] && code > last_data_dword) begin
        record_error[r] = 1'b1;
      end
      if (is_position[r] && previous_is_position && code <= previous_code) begin
        record_error[r] = 1'b1;
      end
    end
  end

  // Ordinal of each position record
  always_comb begin
    logic [3:0] running;
    running = '0;
    for (int r = 0; r < MAX_RECORDS; r++) begin
      position_index[r] = running;
      running = running + 4'(is_position[r]);
    end
  end

  // A position on the last data dword leaves no tail segment
  always_comb begin
    for (int r = 0; r < MAX_RECORDS; r++) begin
      tail_closed[r] = is_position[r] && captured_directory[r].code == last_data_dword;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_valid) begin
      classified_position <= is_position;
      classified_index <= position_index;
      for (int r = 0; r < MAX_RECORDS; r++) begin
        classified_code[r]  <= captured_directory[r].code;
        classified_class[r] <= captured_directory[r].msg_class;
        if (r >= 1 && is_pause[r-1]) begin
          classified_close[r] <= CLOSE_PAUSE;
        end else if (r >= 1 && is_abort[r-1]) begin
          classified_close[r] <= CLOSE_ABORT;
        end else begin
          classified_close[r] <= CLOSE_END;
        end
      end
      classified_malformed <= |record_error;
      classified_start <= is_start[0];
      classified_start_class <= captured_directory[0].msg_class;
      classified_data_end <= last_data_dword + WINDOW_POSITION_WIDTH'(WINDOW_OFFSET);
      classified_pad <= |is_pad;
      classified_tail_closed <= |tail_closed;
    end
  end

  // Compaction: segment k is closed by the k-th position record
  always_comb begin
    for (int k = 0; k < MAX_SEGMENTS; k++) begin
      closing_found[k] = 1'b0;
      closing_code[k]  = '0;
      closing_class[k] = '0;
      closing_close[k] = CLOSE_NONE;
      for (int r = 0; r < MAX_RECORDS; r++) begin
        if (classified_position[r] && classified_index[r] == 4'(k)) begin
          closing_found[k] = 1'b1;
          closing_code[k]  = closing_code[k] | classified_code[r];
          closing_class[k] = closing_class[k] | classified_class[r];
          closing_close[k] = classified_close[r];
        end
      end
    end
  end

  assign first_class = classified_start ? classified_start_class : open_class;

  always_comb begin
    tail_class = first_class;
    for (int k = 0; k < MAX_SEGMENTS; k++) begin
      if (closing_found[k]) begin
        tail_class = closing_class[k];
      end
    end
  end

  always_comb begin
    new_plan.malformed  = classified_malformed;
    new_plan.no_message = !classified_start && !open_segment;
    new_plan.data_end   = classified_data_end;
    for (int k = 0; k < MAX_SEGMENTS; k++) begin
      new_plan.segments[k].msg_class = (k == 0) ? first_class : closing_class[k-1];
      if (closing_found[k]) begin
        new_plan.segments[k].discard = 1'b0;
        new_plan.segments[k].close = closing_close[k];
        new_plan.segments[k].last_position = closing_code[k] +
            WINDOW_POSITION_WIDTH'(WINDOW_OFFSET);
      end else begin
        // Tail segment up to the end of the data area, open or padding
        new_plan.segments[k].discard = classified_pad;
        new_plan.segments[k].close = CLOSE_NONE;
        new_plan.segments[k].last_position = classified_data_end;
      end
    end
  end

  // Stage flags and the segment left open for the next flit
  // A stage flag upset would add or lose a plan and pair every later flit with the wrong one, and
  // an open class upset would file the next flit's first segment under another class. The four
  // sit in one vote register.
  always_comb begin
    control_next.capture_valid = capture;
    control_next.classified_valid = capture_valid;
    control_next.open_segment = open_segment;
    control_next.open_class = open_class;
    if (clear_open_segment) begin
      control_next.open_segment = 1'b0;
    end else if (classified_valid) begin
      control_next.open_segment = !classified_pad && !classified_tail_closed;
      control_next.open_class   = tail_class;
    end
  end

  um_vote_reg #(
      .WIDTH($bits(control_t))
  ) u_control (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (control_next),
      .q   (control)
  );

  assign capture_valid    = control.capture_valid;
  assign classified_valid = control.classified_valid;
  assign open_segment     = control.open_segment;
  assign open_class       = control.open_class;

  um_unpack_fifo #(
      .WIDTH(PLAN_WIDTH),
      .DEPTH(PLAN_DEPTH)
  ) u_plan_fifo (
      .clk,
      .rst_n,
      .push_valid({1'b0, classified_valid}),
      .push_data({new_plan, new_plan}),
      .pop(plan_pop),
      .head(plan),
      .not_empty(plan_valid),
      .count(plan_count)
  );

  assign plans_outstanding = 3'(capture_valid) + 3'(classified_valid) + 3'(plan_count);
  assign drained = !capture_valid && !classified_valid;

endmodule
