// Framing control of the packer: one plan per cycle for the flit being filled.
// A plan places a window of up to two skid beats (the rest of the current beat,
// then the next beat of the same message or the head of the next segment) at the
// fill position, writes the records that the window needs and closes the flit
// when its data area is full or must end early. The data area shrinks as records
// are added, so every decision is made with the record count that it leaves.
module um_packer_arbiter
  import um_pkg::*;
  import um_packer_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   flush,
    input  logic       [                 7:0]      pause_timeout,
    // Skid entries of every class
    input  logic       [     NUM_CLASSES-1:0][1:0] entry_valid,
    input  beat_info_t [     NUM_CLASSES-1:0][1:0] entry_info,
    output logic       [     NUM_CLASSES-1:0][1:0] pop_count,
    // Flit buffer state
    input  logic       [                 1:0]      buffer_full,
    input  logic                                   present_buffer,
    input  logic       [BEAT_INDEX_WIDTH-1:0]      present_beat,
    output plan_t                                  plan
);

  localparam logic [7:0] AREA_DWORDS = 8'(PAYLOAD_DWORDS);
  localparam logic [7:0] BEAT_DWORDS_8 = 8'(BEAT_DWORDS);

  typedef struct packed {
    logic                   found;
    logic [CLASS_WIDTH-1:0] class_index;
  } pick_t;

  // Round robin: the class after `previous` first
  function automatic pick_t round_robin(input logic [NUM_CLASSES-1:0] request,
                                        input logic [CLASS_WIDTH-1:0] previous);
    pick_t result;
    logic [CLASS_WIDTH-1:0] candidate;
    result = '0;
    for (int unsigned step = NUM_CLASSES; step >= 1; step--) begin
      candidate = previous + CLASS_WIDTH'(step);
      if (request[candidate]) begin
        result.found       = 1'b1;
        result.class_index = candidate;
      end
    end
    return result;
  endfunction

  function automatic logic [7:0] area_end8(input logic [RECORD_COUNT_WIDTH+1:0] count);
    return 8'(area_end(count));
  endfunction

  function automatic logic [7:0] min8(input logic [7:0] left, input logic [7:0] right);
    return (left < right) ? left : right;
  endfunction

  function automatic record_t make_record(input logic [CLASS_WIDTH-1:0] record_class,
                                          input logic [5:0] code);
    return '{msg_class: record_class, code: code};
  endfunction

  // State
  logic                                                         fill_q;
  logic        [    POSITION_WIDTH-1:0]                         write_q;
  logic        [RECORD_COUNT_WIDTH-1:0]                         records_q;
  logic                                                         open_q;
  logic        [       CLASS_WIDTH-1:0]                         current_q;
  logic        [    POSITION_WIDTH-1:0]                         segment_start_q;
  logic        [       NUM_CLASSES-1:0][DWORD_OFFSET_WIDTH-1:0] offset_q;
  logic        [       CLASS_WIDTH-1:0]                         previous_q;
  logic        [                   7:0]                         idle_q;
  logic                                                         force_q;
  logic        [       CLASS_WIDTH-1:0]                         force_class_q;

  logic                                                         fill_d;
  logic        [    POSITION_WIDTH-1:0]                         write_d;
  logic        [RECORD_COUNT_WIDTH-1:0]                         records_d;
  logic                                                         open_d;
  logic        [       CLASS_WIDTH-1:0]                         current_d;
  logic        [    POSITION_WIDTH-1:0]                         segment_start_d;
  logic        [       NUM_CLASSES-1:0][DWORD_OFFSET_WIDTH-1:0] offset_d;
  logic        [       CLASS_WIDTH-1:0]                         previous_d;
  logic        [                   7:0]                         idle_d;
  logic                                                         force_d;
  logic        [       CLASS_WIDTH-1:0]                         force_class_d;

  // Working values
  logic        [       NUM_CLASSES-1:0]                         head_valid;
  logic        [                   7:0]                         write_position;
  logic        [                   7:0]                         records_held;
  logic                                                         fresh;
  logic                                                         fill_full;
  logic        [                   7:0]                         limit_end;
  logic                                                         can_close;
  logic                                                         timed_out;
  pick_t                                                        other_pick;
  pick_t                                                        any_pick;
  pick_t                                                        next_pick;
  logic                                                         next_last;

  logic                                                         do_place;
  logic        [       CLASS_WIDTH-1:0]                         chosen_class;
  logic                                                         start_record;
  logic                                                         continues;
  logic        [                   7:0]                         records_at_start;
  logic        [                   7:0]                         head_dwords;
  logic        [                   7:0]                         window_dwords;
  logic                                                         merge_same;
  logic                                                         ends;
  logic                                                         end_abort;
  logic        [                   7:0]                         records_at_end;
  logic        [                   7:0]                         area_end_pause;
  logic        [                   7:0]                         area_end_pad;
  logic        [                   7:0]                         window_end;
  logic        [                   7:0]                         room;
  logic                                                         trap;
  logic                                                         next_mergeable;
  logic        [                   7:0]                         next_dwords;

  // Per class and per record count, ready before the class is chosen
  logic        [       NUM_CLASSES-1:0][                   7:0] class_head_dwords;
  logic        [       NUM_CLASSES-1:0]                         class_merge;
  logic        [       NUM_CLASSES-1:0][                   7:0] class_window_dwords;
  logic        [       NUM_CLASSES-1:0]                         class_ends;
  logic        [       NUM_CLASSES-1:0]                         class_end_abort;
  pick_t       [       NUM_CLASSES-1:0]                         class_next_pick;
  logic        [       NUM_CLASSES-1:0]                         class_next_last;
  logic        [       NUM_CLASSES-1:0][       NUM_CLASSES-1:0] class_next_request;
  logic        [                   4:0][                   7:0] area_end_after;
  // Signed distances from the write position, so the window's end is compared without a sum
  logic        [                   4:0][                   7:0] area_gap_after;
  logic signed [                   7:0]                         limit_gap;
  logic signed [                   7:0]                         segment_gap;
  logic signed [                   7:0]                         start_gap;
  logic signed [                   7:0]                         window_gap;
  logic        [                   7:0]                         timeout_limit_q;

  logic        [                   7:0]                         place;
  logic signed [                   7:0]                         window_span;
  logic                                                         goes_on;
  logic                                                         ends_past_records;
  logic                                                         ends_past_limit;
  logic                                                         ends_at_area;
  logic                                                         split_fits;
  logic                                                         whole_after_checks;
  logic                                                         defer_last;
  logic                                                         room_short;
  logic                                                         pop_head;
  logic                                                         pop_second;
  logic                                                         second_valid;
  logic        [       CLASS_WIDTH-1:0]                         second_class;
  logic        [                   7:0]                         placed_first;
  logic        [                   7:0]                         placed_second;
  logic        [                   2:0]                         record_count;
  record_t     [ RECORDS_PER_CYCLE-1:0]                         records;
  logic                                                         close;
  logic        [    POSITION_WIDTH-1:0]                         close_end;
  logic                                                         patch;
  logic                                                         message_end;
  logic                                                         limit_stall;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      head_valid[c] = entry_valid[c][0];
    end
    write_position = 8'(write_q);
    records_held   = 8'(records_q);
    fresh          = (write_q == '0) && (records_q == '0);
    fill_full      = buffer_full[fill_q];
    // The buffer still being sent can take dwords of beats already taken
    if (!fill_full) begin
      limit_end = AREA_DWORDS;
    end else if (present_buffer != fill_q || present_beat == '0) begin
      limit_end = 8'd0;
    end else begin
      limit_end = {2'b00, present_beat, 3'b000} - 8'd2;
    end
    can_close  = ~fill_full;
    timed_out  = idle_q >= timeout_limit_q;
    other_pick = round_robin(head_valid & ~(NUM_CLASSES'(1) << current_q), previous_q);
    any_pick   = round_robin(head_valid, previous_q);
  end

  // Window of every class and the candidate behind it, ready before the choice
  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      class_head_dwords[c] = 8'(entry_info[c][0].dwords) - 8'(offset_q[c]);
      class_merge[c] = ~entry_info[c][0].last & entry_valid[c][1];
      class_window_dwords[c] = class_head_dwords[c]
          + (class_merge[c] ? 8'(entry_info[c][1].dwords) : 8'd0);
      class_ends[c] = entry_info[c][0].last | (class_merge[c] & entry_info[c][1].last);
      class_end_abort[c] = entry_info[c][0].last ? entry_info[c][0].aborted
          : entry_info[c][1].aborted;
      for (int unsigned other = 0; other < NUM_CLASSES; other++) begin
        class_next_request[c][other] = (other == c) ? entry_valid[c][1] : entry_valid[other][0];
      end
      class_next_pick[c] = round_robin(class_next_request[c], CLASS_WIDTH'(c));
      class_next_last[c] = (class_next_pick[c].class_index == CLASS_WIDTH'(c))
          ? entry_info[c][1].last : entry_info[class_next_pick[c].class_index][0].last;
    end
  end

  // Area ends with up to four more records, and the distances to them
  always_comb begin
    for (int unsigned k = 0; k <= 4; k++) begin
      area_end_after[k] = area_end8(6'(records_held + 8'(k)));
      area_gap_after[k] = area_end_after[k] - write_position;
    end
    limit_gap   = limit_end - write_position;
    segment_gap = 8'(segment_start_q) + 8'd2 - write_position;
  end

  always_comb begin
    fill_d             = fill_q;
    write_d            = write_q;
    records_d          = records_q;
    open_d             = open_q;
    current_d          = current_q;
    segment_start_d    = segment_start_q;
    offset_d           = offset_q;
    previous_d         = previous_q;
    force_d            = force_q;
    force_class_d      = force_class_q;
    pop_count          = '0;

    do_place           = 1'b0;
    chosen_class       = current_q;
    start_record       = 1'b0;
    continues          = 1'b0;
    patch              = 1'b0;
    place              = '0;
    second_valid       = 1'b0;
    second_class       = current_q;
    record_count       = '0;
    records            = '0;
    close              = 1'b0;
    close_end          = write_q;
    message_end        = 1'b0;
    limit_stall        = 1'b0;
    area_end_pause     = area_end_after[2];
    area_end_pad       = area_end_after[3];

    records_at_start   = '0;
    head_dwords        = '0;
    window_dwords      = '0;
    merge_same         = 1'b0;
    ends               = 1'b0;
    end_abort          = 1'b0;
    records_at_end     = '0;
    window_end         = '0;
    start_gap          = '0;
    window_gap         = '0;
    window_span        = '0;
    goes_on            = 1'b0;
    ends_past_records  = 1'b0;
    ends_past_limit    = 1'b0;
    ends_at_area       = 1'b0;
    split_fits         = 1'b0;
    whole_after_checks = 1'b0;
    defer_last         = 1'b0;
    room_short         = 1'b0;
    pop_head           = 1'b0;
    pop_second         = 1'b0;
    room               = '0;
    trap               = 1'b0;
    next_pick          = '0;
    next_last          = 1'b0;
    next_mergeable     = 1'b0;
    next_dwords        = '0;

    // What to do this cycle
    if (open_q) begin
      if (head_valid[current_q]) begin
        do_place     = 1'b1;
        chosen_class = current_q;
        continues    = 1'b1;
      end else if (timed_out && fresh) begin
        // A start record pauses the open segment without data
        if (other_pick.found) begin
          do_place     = 1'b1;
          chosen_class = other_pick.class_index;
          start_record = 1'b1;
        end
      end else if (timed_out) begin
        if (other_pick.found && records_held + 8'd2 <= 8'(SEGMENT_START_RECORDS)
            && ((write_position == area_end_pause) ? can_close : !(area_end_pause - write_position == 8'd1 && 2'(records_held + 8'd2) == 2'd0))) begin
          // Pause and hand the rest of the flit to another class
          records[record_count[1:0]] = make_record(current_q, RECORD_PAUSE);
          record_count = record_count + 3'd1;
          records[record_count[1:0]] =
              make_record(other_pick.class_index, 6'(write_position - 8'd1));
          record_count = record_count + 3'd1;
          open_d = 1'b0;
          if (write_position == area_end_pause) begin
            close = 1'b1;
          end
        end else if (can_close) begin
          // Nothing else to send: close the flit early
          open_d = 1'b0;
          close  = 1'b1;
          if (write_position == area_end_pause) begin
            records[record_count[1:0]] = make_record(current_q, RECORD_PAUSE);
            record_count = record_count + 3'd1;
            records[record_count[1:0]] = make_record(current_q, 6'(write_position - 8'd1));
            record_count = record_count + 3'd1;
          end else if (write_position < area_end_pad) begin
            records[record_count[1:0]] = make_record(current_q, RECORD_PAUSE);
            record_count = record_count + 3'd1;
            records[record_count[1:0]] = make_record(current_q, 6'(write_position - 8'd1));
            record_count = record_count + 3'd1;
            records[record_count[1:0]] = make_record(current_q, RECORD_PAD);
            record_count = record_count + 3'd1;
          end else begin
            // A pad would leave no dword to pad, so the last dword gets its own segment
            records[record_count[1:0]] = make_record(current_q, RECORD_PAUSE);
            record_count = record_count + 3'd1;
            records[record_count[1:0]] = make_record(current_q, 6'(write_position - 8'd2));
            record_count = record_count + 3'd1;
            records[record_count[1:0]] = make_record(current_q, RECORD_PAUSE);
            record_count = record_count + 3'd1;
            records[record_count[1:0]] = make_record(current_q, 6'(write_position - 8'd1));
            record_count = record_count + 3'd1;
          end
        end
      end
    end else if (!fresh) begin
      // A position record waits for the class of the next segment
      if (records_held > 8'(SEGMENT_START_RECORDS)) begin
        if (can_close) begin
          records[record_count[1:0]] = make_record(current_q, RECORD_PAD);
          record_count = record_count + 3'd1;
          close = 1'b1;
        end
      end else if (any_pick.found) begin
        do_place     = 1'b1;
        chosen_class = any_pick.class_index;
        patch        = 1'b1;
      end else if (timed_out && can_close) begin
        records[record_count[1:0]] = make_record(current_q, RECORD_PAD);
        record_count = record_count + 3'd1;
        close = 1'b1;
      end
    end else if (force_q) begin
      if (head_valid[force_class_q]) begin
        do_place     = 1'b1;
        chosen_class = force_class_q;
        start_record = 1'b1;
      end
    end else if (any_pick.found) begin
      do_place     = 1'b1;
      chosen_class = any_pick.class_index;
      start_record = 1'b1;
    end

    // Window of the chosen class
    if (do_place) begin
      records_at_start = records_held + 8'(start_record);
      head_dwords      = class_head_dwords[chosen_class];
      merge_same       = class_merge[chosen_class];
      window_dwords    = class_window_dwords[chosen_class];
      ends             = class_ends[chosen_class];
      end_abort        = class_end_abort[chosen_class];
      records_at_end   = records_at_start + (end_abort ? 8'd2 : 8'd1);
      start_gap        = start_record ? area_gap_after[1] : area_gap_after[0];
      window_gap       = area_gap_after[3'(start_record)+3'd1+3'(end_abort)];
      window_end       = write_position + window_dwords;
      window_span      = window_dwords;
      room             = (limit_gap > 0) ? limit_gap : 8'd0;
      if (merge_same) begin
        second_valid = 1'b1;
        second_class = chosen_class;
      end

      // Candidate for the next segment, placed behind a message end
      next_pick = class_next_pick[chosen_class];
      next_last = class_next_last[chosen_class];
      next_mergeable = next_pick.found && !merge_same && !next_last
          && records_at_end <= 8'(SEGMENT_START_RECORDS);
      trap = (window_gap - window_dwords == 8'd1) && (2'(records_at_end) == 2'd0);
      // The last beat of a message waits a cycle so that it can share a window with another
      // class's head, which covers the dword that its records would leave
      defer_last = trap && merge_same && next_pick.found && next_pick.class_index != chosen_class
          && !next_last && records_at_end <= 8'(SEGMENT_START_RECORDS);

      // Which skid beats the window empties, decided beside the placement so that the pops do
      // not wait for the dword count
      goes_on = !ends || window_span > start_gap;
      ends_past_records = window_span > window_gap;
      ends_past_limit = window_span > limit_gap;
      ends_at_area = window_span == window_gap;
      room_short = room + 8'd1 < window_dwords;
      split_fits = continues ? segment_gap <= window_span : window_dwords >= 8'd2;
      whole_after_checks = ends_at_area || records_at_end > 8'(SEGMENT_START_RECORDS)
          || (next_mergeable && limit_gap > window_span) || !trap || defer_last
          || (!next_mergeable && split_fits);
      if (room == 8'd0) begin
        pop_head   = 1'b0;
        pop_second = 1'b0;
      end else if (goes_on) begin
        pop_head   = start_gap >= head_dwords && room >= head_dwords;
        pop_second = merge_same && start_gap >= window_dwords && room >= window_dwords;
      end else if (ends_past_records) begin
        pop_head   = room_short ? room >= head_dwords : merge_same;
        pop_second = 1'b0;
      end else if (ends_past_limit) begin
        pop_head   = room >= head_dwords;
        pop_second = 1'b0;
      end else begin
        pop_head = whole_after_checks;
        if (merge_same) begin
          pop_second = ends_at_area || records_at_end > 8'(SEGMENT_START_RECORDS) || !trap
              || (!defer_last && split_fits);
        end else begin
          pop_second = !ends_at_area && records_at_end <= 8'(SEGMENT_START_RECORDS)
              && next_mergeable && limit_gap > window_span
              && window_gap - window_span >= 8'sd8 && limit_gap - window_span >= 8'sd8;
        end
      end

      if (room == 8'd0) begin
        limit_stall = 1'b1;
      end else if (goes_on) begin
        // The message goes on past this window or past the flit
        place = min8(min8(window_dwords, start_gap), room);
        if (place == start_gap) begin
          close = 1'b1;
        end
      end else if (ends_past_records) begin
        // The end fits only without its records: pause a dword early and carry it
        if (room_short) begin
          place = room;
        end else begin
          place = window_dwords - 8'd1;
          records[record_count[1:0]] = make_record(chosen_class, RECORD_PAUSE);
          record_count = record_count + 3'd1;
          records[record_count[1:0]] = make_record(chosen_class, 6'(write_position + place - 8'd1));
          record_count = record_count + 3'd1;
          close = 1'b1;
        end
      end else if (ends_past_limit) begin
        place = room;
      end else if (ends_at_area) begin
        place = window_dwords;
        if (end_abort) begin
          records[record_count[1:0]] = make_record(chosen_class, RECORD_ABORT);
          record_count = record_count + 3'd1;
        end
        records[record_count[1:0]] = make_record(chosen_class, 6'(window_end - 8'd1));
        record_count = record_count + 3'd1;
        message_end = ~end_abort;
        close = 1'b1;
      end else if (records_at_end > 8'(SEGMENT_START_RECORDS)) begin
        place = window_dwords;
        if (end_abort) begin
          records[record_count[1:0]] = make_record(chosen_class, RECORD_ABORT);
          record_count = record_count + 3'd1;
        end
        records[record_count[1:0]] = make_record(chosen_class, 6'(window_end - 8'd1));
        record_count = record_count + 3'd1;
        message_end = ~end_abort;
      end else if (next_mergeable && limit_gap > window_span) begin
        // Tail of one message and head of the next in one cycle
        next_dwords =
            min8(min8(BEAT_DWORDS_8, window_gap - window_dwords), limit_gap - window_dwords);
        place = window_dwords + next_dwords;
        second_valid = 1'b1;
        second_class = next_pick.class_index;
        if (end_abort) begin
          records[record_count[1:0]] = make_record(chosen_class, RECORD_ABORT);
          record_count = record_count + 3'd1;
        end
        records[record_count[1:0]] = make_record(next_pick.class_index, 6'(window_end - 8'd1));
        record_count = record_count + 3'd1;
        message_end = ~end_abort;
        if (window_dwords + next_dwords == window_gap) begin
          close = 1'b1;
        end
      end else if (defer_last) begin
        place = head_dwords;
      end else if (trap && next_mergeable) begin
        // The next head can cover the last dword once the old flit moves on
        limit_stall = 1'b1;
      end else if (trap && split_fits) begin
        // One dword would be left that no record can pad: split the last dword off
        place = window_dwords;
        records[record_count[1:0]] = make_record(chosen_class, RECORD_PAUSE);
        record_count = record_count + 3'd1;
        records[record_count[1:0]] = make_record(chosen_class, 6'(window_end - 8'd2));
        record_count = record_count + 3'd1;
        if (end_abort) begin
          records[record_count[1:0]] = make_record(chosen_class, RECORD_ABORT);
          record_count = record_count + 3'd1;
        end
        records[record_count[1:0]] = make_record(chosen_class, 6'(window_end - 8'd1));
        record_count = record_count + 3'd1;
        message_end = ~end_abort;
        close = 1'b1;
      end else if (trap) begin
        // A one-dword segment cannot end here: pad the flit and send it next time
        patch = 1'b0;
        if (can_close) begin
          records[record_count[1:0]] = make_record(current_q, RECORD_PAD);
          record_count = record_count + 3'd1;
          close = 1'b1;
        end
      end else begin
        place = window_dwords;
        if (end_abort) begin
          records[record_count[1:0]] = make_record(chosen_class, RECORD_ABORT);
          record_count = record_count + 3'd1;
        end
        records[record_count[1:0]] = make_record(
            next_pick.found ? next_pick.class_index : chosen_class, 6'(window_end - 8'd1));
        record_count = record_count + 3'd1;
        message_end = ~end_abort;
      end
    end

    // Pieces taken from the skid buffers
    placed_first  = min8(place, head_dwords);
    placed_second = place - placed_first;
    if (place != '0) begin
      if (pop_head) begin
        pop_count[chosen_class] = 2'd1;
        offset_d[chosen_class]  = '0;
      end else begin
        offset_d[chosen_class] = offset_q[chosen_class] + DWORD_OFFSET_WIDTH'(placed_first);
      end
      if (second_valid && placed_second != '0) begin
        if (pop_second) begin
          pop_count[second_class] = pop_count[second_class] + 2'd1;
          offset_d[second_class]  = '0;
        end else begin
          offset_d[second_class] = DWORD_OFFSET_WIDTH'(placed_second);
        end
      end
    end

    // Segment state
    if (do_place && (place != '0 || record_count != '0)) begin
      if (!continues) begin
        previous_d = chosen_class;
      end
      if (start_record && force_q) begin
        force_d = 1'b0;
      end
      if (record_count != '0 && !(ends && window_span > start_gap)) begin
        if (second_valid && !merge_same) begin
          open_d          = 1'b1;
          current_d       = second_class;
          segment_start_d = 6'(window_end);
          previous_d      = second_class;
        end else begin
          open_d    = 1'b0;
          current_d = chosen_class;
        end
      end else begin
        open_d    = 1'b1;
        current_d = chosen_class;
        if (!continues) begin
          segment_start_d = 6'(write_position);
        end
      end
      if (ends && window_span <= start_gap && window_span > window_gap && record_count != '0) begin
        force_d       = 1'b1;
        force_class_d = chosen_class;
      end
    end

    // Start record goes in front of the records of the window
    if (start_record && (place != '0 || record_count != '0)) begin
      for (int unsigned r = RECORDS_PER_CYCLE - 1; r >= 1; r--) begin
        records[r] = records[r-1];
      end
      records[0]   = make_record(chosen_class, RECORD_START);
      record_count = record_count + 3'd1;
    end
    if (!(place != '0 || record_count != '0)) begin
      patch = 1'b0;
    end

    if (close) begin
      close_end = POSITION_WIDTH'(write_position + place);
      fill_d    = ~fill_q;
      write_d   = '0;
      records_d = '0;
      if (open_d) begin
        segment_start_d = '0;
      end
    end else begin
      write_d   = 6'(write_position + place);
      records_d = 4'(records_held + 8'(record_count));
    end
  end

  // Plan for the flit buffer
  always_comb begin
    plan                = '0;
    plan.valid          = (place != '0) || (record_count != '0) || close || patch;
    plan.buffer         = fill_q;
    plan.first_class    = chosen_class;
    plan.first_offset   = offset_q[chosen_class];
    plan.first_dwords   = DWORD_COUNT_WIDTH'(head_dwords);
    plan.second_class   = second_class;
    plan.second_entry   = second_valid && (second_class == chosen_class);
    plan.write_start    = write_q;
    plan.write_dwords   = WINDOW_COUNT_WIDTH'(place);
    plan.record_base    = records_q;
    plan.record_count   = record_count;
    plan.records        = records;
    plan.patch          = patch;
    plan.patch_index    = records_q - 1'b1;
    plan.patch_class    = chosen_class;
    plan.message_end    = message_end;
    plan.close          = close;
    plan.close_records  = 4'(records_held + 8'(record_count));
    plan.close_data_end = close_end;
  end

  always_comb begin
    if (plan.valid && (place != '0 || close || record_count != '0)) begin
      idle_d = '0;
    end else if (limit_stall || idle_q == '1) begin
      idle_d = idle_q;
    end else begin
      idle_d = idle_q + 1'b1;
    end
  end

  // Framing state
  // An upset of any of these misplaces or drops dwords or records of the flit being filled,
  // and the parity moves with them, so each is voted. A flush loads the reset value.
  um_vote_reg #(
      .WIDTH(1)
  ) u_fill (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (fill_d & ~flush),
      .q   (fill_q)
  );

  um_vote_reg #(
      .WIDTH(POSITION_WIDTH)
  ) u_write (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (flush ? '0 : write_d),
      .q   (write_q)
  );

  um_vote_reg #(
      .WIDTH(RECORD_COUNT_WIDTH)
  ) u_records (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (flush ? '0 : records_d),
      .q   (records_q)
  );

  um_vote_reg #(
      .WIDTH(1)
  ) u_open (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (open_d & ~flush),
      .q   (open_q)
  );

  um_vote_reg #(
      .WIDTH(CLASS_WIDTH)
  ) u_current (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (flush ? '0 : current_d),
      .q   (current_q)
  );

  um_vote_reg #(
      .WIDTH(POSITION_WIDTH)
  ) u_segment_start (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (flush ? '0 : segment_start_d),
      .q   (segment_start_q)
  );

  um_vote_reg #(
      .WIDTH(NUM_CLASSES * DWORD_OFFSET_WIDTH)
  ) u_offset (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (flush ? '0 : offset_d),
      .q   (offset_q)
  );

  um_vote_reg #(
      .WIDTH(1)
  ) u_force (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (force_d & ~flush),
      .q   (force_q)
  );

  um_vote_reg #(
      .WIDTH(CLASS_WIDTH)
  ) u_force_class (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (flush ? '0 : force_class_d),
      .q   (force_class_q)
  );

  // Order and pacing
  // These only change which class goes next or when a segment pauses, never the bytes of a
  // flit, so they keep one copy.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      previous_q      <= CLASS_WIDTH'(NUM_CLASSES - 1);
      idle_q          <= '0;
      timeout_limit_q <= 8'd1;
    end else begin
      previous_q      <= previous_d;
      idle_q          <= idle_d;
      timeout_limit_q <= (pause_timeout == 8'd0) ? 8'd1 : pause_timeout;
    end
  end

endmodule
