// Record directory parser of the message unpacker.
// The directory arrives with the first beat of each payload flit. We check it against the
// decoding rules and turn it into a list of segments (last window position, class and closing
// kind) for the segment walker. Flits are 8 beats, so the two stages never hold two flits. The
// stages and plans carry parity, and a plan that fails it is held back from the walker.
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
    input  logic                                stopped,
    input  logic                                plan_pop,
    output flit_plan_t                          plan,
    output logic                                plan_valid,
    output logic                                error,
    output logic       [                   2:0] plans_outstanding,
    output logic                                drained
);

  localparam int unsigned PLAN_DEPTH = 2;
  localparam int unsigned CODE_WIDTH = 6;
  localparam logic [CODE_WIDTH-1:0] LAST_DWORD = CODE_WIDTH'(PAYLOAD_DWORDS - 1);
  localparam int unsigned CAPTURE_PARITY_WIDTH = MAX_RECORDS + 1;
  localparam int unsigned CLASSIFIED_PARITY_WIDTH = MAX_RECORDS + 1;
  localparam int unsigned PLAN_PARITY_WIDTH = MAX_SEGMENTS + 1;

  typedef struct packed {
    logic                   capture_valid;
    logic                   classified_valid;
    logic                   open_segment;
    logic [CLASS_WIDTH-1:0] open_class;
  } control_t;

  control_t                                                  control;
  control_t                                                  control_next;

  // Stage 1: captured directory
  logic                                                      capture_valid;
  logic       [     RECORD_COUNT_WIDTH-1:0]                  captured_count;
  directory_t                                                captured_directory;
  logic       [   CAPTURE_PARITY_WIDTH-1:0]                  captured_parity;
  logic                                                      captured_intact;

  // Record classes
  logic       [            MAX_RECORDS-1:0]                  present;
  logic       [            MAX_RECORDS-1:0]                  is_position;
  logic       [            MAX_RECORDS-1:0]                  is_reserved;
  logic       [            MAX_RECORDS-1:0]                  is_pause;
  logic       [            MAX_RECORDS-1:0]                  is_abort;
  logic       [            MAX_RECORDS-1:0]                  is_pad;
  logic       [            MAX_RECORDS-1:0]                  is_start;
  logic       [            MAX_RECORDS-1:0]                  record_error;
  logic       [             CODE_WIDTH-1:0]                  last_data_dword;
  logic       [       RECORD_COUNT_WIDTH:0]                  directory_dwords;
  logic       [            MAX_RECORDS-1:0][            3:0] position_index;
  logic       [            MAX_RECORDS-1:0]                  tail_closed;

  // Stage 2: classified directory
  logic                                                      classified_valid;
  logic       [CLASSIFIED_PARITY_WIDTH-1:0]                  classified_parity;
  logic                                                      captured_corrupt;
  logic                                                      classified_intact;

  // Open segment left by the previous flit
  logic                                                      open_segment;
  logic       [            CLASS_WIDTH-1:0]                  open_class;

  // Compacted position records
  logic       [           MAX_SEGMENTS-1:0]                  closing_found;
  logic       [           MAX_SEGMENTS-1:0][ CODE_WIDTH-1:0] closing_code;
  logic       [           MAX_SEGMENTS-1:0][CLASS_WIDTH-1:0] closing_class;
  close_e     [           MAX_SEGMENTS-1:0]                  closing_close;
  logic       [            CLASS_WIDTH-1:0]                  first_class;
  logic       [            CLASS_WIDTH-1:0]                  tail_class;
  flit_plan_t                                                new_plan;
  logic                                                      plan_waiting;
  logic                                                      plan_intact;
  logic       [ $clog2(PLAN_DEPTH + 1)-1:0]                  plan_count;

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

  // Classified records, plan entries and their check bits
  typedef struct packed {
    logic                   position;
    logic [3:0]             index;
    logic [CODE_WIDTH-1:0]  code;
    logic [CLASS_WIDTH-1:0] msg_class;
    close_e                 close;
  } classified_record_t;

  typedef struct packed {
    logic                             malformed;
    logic                             start;
    logic [CLASS_WIDTH-1:0]           start_class;
    logic [WINDOW_POSITION_WIDTH-1:0] data_end;
    logic                             pad;
    logic                             tail_closed;
  } classified_flags_t;

  typedef struct packed {
    logic [PLAN_PARITY_WIDTH-1:0] parity;
    flit_plan_t                   plan;
  } plan_entry_t;

  localparam int unsigned PLAN_WIDTH = $bits(plan_entry_t);

  classified_record_t [MAX_RECORDS-1:0] classify_records;
  classified_flags_t classify_flags;
  classified_record_t [MAX_RECORDS-1:0] classified;
  classified_flags_t classified_flags;
  plan_entry_t new_entry;
  plan_entry_t head_entry;

  // Parity groups: a record of the captured directory, a classified record, a segment of the
  // plan, and the few fields that apply to the whole flit
  function automatic logic [CAPTURE_PARITY_WIDTH-1:0] capture_parity(
      logic [RECORD_COUNT_WIDTH-1:0] count, directory_t records);
    logic [CAPTURE_PARITY_WIDTH-1:0] parity;
    for (int r = 0; r < MAX_RECORDS; r++) begin
      parity[r] = ^records[r];
    end
    parity[MAX_RECORDS] = ^count;
    return parity;
  endfunction

  function automatic logic [CLASSIFIED_PARITY_WIDTH-1:0] classified_parity_of(
      classified_record_t [MAX_RECORDS-1:0] records, classified_flags_t flags);
    logic [CLASSIFIED_PARITY_WIDTH-1:0] parity;
    for (int r = 0; r < MAX_RECORDS; r++) begin
      parity[r] = ^records[r];
    end
    parity[MAX_RECORDS] = ^flags;
    return parity;
  endfunction

  function automatic logic [PLAN_PARITY_WIDTH-1:0] plan_parity(flit_plan_t value);
    logic [PLAN_PARITY_WIDTH-1:0] parity;
    for (int k = 0; k < MAX_SEGMENTS; k++) begin
      parity[k] = ^value.segments[k];
    end
    parity[MAX_SEGMENTS] = ^{value.malformed, value.no_message, value.data_end};
    return parity;
  endfunction

  // Stage 1 check
  always_ff @(posedge clk) begin
    if (capture) begin
      captured_parity <= capture_parity(record_count, directory);
    end
  end

  assign captured_intact = capture_parity(captured_count, captured_directory) == captured_parity;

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

  always_comb begin
    for (int r = 0; r < MAX_RECORDS; r++) begin
      classify_records[r].position = is_position[r];
      classify_records[r].index = position_index[r];
      classify_records[r].code = captured_directory[r].code;
      classify_records[r].msg_class = captured_directory[r].msg_class;
      if (r >= 1 && is_pause[r-1]) begin
        classify_records[r].close = CLOSE_PAUSE;
      end else if (r >= 1 && is_abort[r-1]) begin
        classify_records[r].close = CLOSE_ABORT;
      end else begin
        classify_records[r].close = CLOSE_END;
      end
    end
    classify_flags.malformed = |record_error;
    classify_flags.start = is_start[0];
    classify_flags.start_class = captured_directory[0].msg_class;
    classify_flags.data_end = last_data_dword + WINDOW_POSITION_WIDTH'(WINDOW_OFFSET);
    classify_flags.pad = |is_pad;
    classify_flags.tail_closed = |tail_closed;
  end

  // Stage 2
  always_ff @(posedge clk) begin
    if (capture_valid) begin
      classified <= classify_records;
      classified_flags <= classify_flags;
      classified_parity <= classified_parity_of(classify_records, classify_flags);
      captured_corrupt <= !captured_intact;
    end
  end

  assign classified_intact = classified_parity_of(
      classified, classified_flags
  ) == classified_parity;

  // Compaction: segment k is closed by the k-th position record
  always_comb begin
    for (int k = 0; k < MAX_SEGMENTS; k++) begin
      closing_found[k] = 1'b0;
      closing_code[k]  = '0;
      closing_class[k] = '0;
      closing_close[k] = CLOSE_NONE;
      for (int r = 0; r < MAX_RECORDS; r++) begin
        if (classified[r].position && classified[r].index == 4'(k)) begin
          closing_found[k] = 1'b1;
          closing_code[k]  = closing_code[k] | classified[r].code;
          closing_class[k] = closing_class[k] | classified[r].msg_class;
          closing_close[k] = classified[r].close;
        end
      end
    end
  end

  assign first_class = classified_flags.start ? classified_flags.start_class : open_class;

  always_comb begin
    tail_class = first_class;
    for (int k = 0; k < MAX_SEGMENTS; k++) begin
      if (closing_found[k]) begin
        tail_class = closing_class[k];
      end
    end
  end

  always_comb begin
    new_plan.malformed  = classified_flags.malformed;
    new_plan.no_message = !classified_flags.start && !open_segment;
    new_plan.data_end   = classified_flags.data_end;
    for (int k = 0; k < MAX_SEGMENTS; k++) begin
      new_plan.segments[k].msg_class = (k == 0) ? first_class : closing_class[k-1];
      if (closing_found[k]) begin
        new_plan.segments[k].discard = 1'b0;
        new_plan.segments[k].close = closing_close[k];
        new_plan.segments[k].last_position = closing_code[k] +
            WINDOW_POSITION_WIDTH'(WINDOW_OFFSET);
      end else begin
        // Tail segment up to the end of the data area, open or padding
        new_plan.segments[k].discard = classified_flags.pad;
        new_plan.segments[k].close = CLOSE_NONE;
        new_plan.segments[k].last_position = classified_flags.data_end;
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
      control_next.open_segment = !classified_flags.pad && !classified_flags.tail_closed;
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

  assign capture_valid = control.capture_valid;
  assign classified_valid = control.classified_valid;
  assign open_segment = control.open_segment;
  assign open_class = control.open_class;

  // Plan FIFO
  // A plan built from a stage that failed its parity gets its flit parity bit inverted, so it is
  // caught at the head like an upset in the FIFO itself.
  assign new_entry.plan = new_plan;
  assign new_entry.parity = plan_parity(
      new_plan
  ) ^ {captured_corrupt || !classified_intact, MAX_SEGMENTS'(0)};

  um_unpack_fifo #(
      .WIDTH(PLAN_WIDTH),
      .DEPTH(PLAN_DEPTH)
  ) u_plan_fifo (
      .clk,
      .rst_n,
      .push_valid({1'b0, classified_valid}),
      .push_data({new_entry, new_entry}),
      .pop(plan_pop),
      .head(head_entry),
      .not_empty(plan_waiting),
      .count(plan_count)
  );

  // Head check
  // A plan that fails is not offered until the unpacker has stopped, so the walker never cuts a
  // window with it. Once stopped, the walker discards every beat and uses the plan only to find
  // the flit's end.
  assign plan = head_entry.plan;
  assign plan_intact = plan_parity(head_entry.plan) == head_entry.parity;
  assign plan_valid = plan_waiting && (plan_intact || stopped);
  assign error = plan_waiting && !plan_intact && !stopped;

  assign plans_outstanding = 3'(capture_valid) + 3'(classified_valid) + 3'(plan_count);
  assign drained = !capture_valid && !classified_valid;

endmodule
