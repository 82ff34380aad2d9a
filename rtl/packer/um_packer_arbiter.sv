// Framing control of the packer: one plan per cycle for the flit being filled.
// A plan places a window of up to two skid beats (the rest of the current beat,
// then the next beat of the same message or the head of the next segment) at the
// fill position, writes the records that the window needs and closes the flit
// when its data area is full or must end early. The data area shrinks as records
// are added, so every decision is made with the record count that it leaves.
// Every class's window is fitted before the class is chosen, with and without a
// start record, and the choice only selects one of the fits.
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

  // How a window ends, in the order in which the cases are tried
  typedef enum logic [3:0] {
    FIT_STALL,
    FIT_GOES_ON,
    FIT_TRIM_TO_ROOM,
    FIT_TRIM,
    FIT_LIMIT,
    FIT_AREA,
    FIT_RECORDS_FULL,
    FIT_MERGE,
    FIT_DEFER,
    FIT_TRAP_WAIT,
    FIT_TRAP,
    FIT_END
  } fit_case_t;

  // A class's window placed at the fill position, with or without a start record in front.
  // A trap places the window only if its last dword can be split off, and the pops are given
  // for both outcomes, indexed by the split.
  typedef struct packed {
    fit_case_t  fit_case;
    logic [7:0] place;
    logic [7:0] place_end;
    logic       place_any;
    logic       place_past_head;
    logic       fills;
    logic       past_start;
    logic       ends_past_records;
    logic       split_continued;
    logic       split_new;
    logic [1:0] pop_head;
    logic [1:0] pop_second;
  } fit_t;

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
  pick_t                                                        other_pick;
  pick_t                                                        any_pick;
  pick_t                                                        next_pick;

  logic                                                         do_place;
  logic        [       CLASS_WIDTH-1:0]                         chosen_class;
  logic                                                         start_record;
  logic                                                         continues;
  logic        [                   7:0]                         head_dwords;
  logic        [                   7:0]                         window_dwords;
  logic                                                         merge_same;
  logic                                                         ends;
  logic                                                         end_abort;
  logic        [                   7:0]                         area_end_pause;
  logic        [                   7:0]                         area_end_pad;
  logic        [                   7:0]                         window_end;
  logic        [                   7:0]                         room;

  // Per class and per record count, ready before the class is chosen
  logic        [       NUM_CLASSES-1:0][                   7:0] class_head_dwords;
  logic        [       NUM_CLASSES-1:0]                         class_merge;
  logic        [       NUM_CLASSES-1:0][                   7:0] class_window_dwords;
  logic        [       NUM_CLASSES-1:0]                         class_ends;
  logic        [       NUM_CLASSES-1:0]                         class_end_abort;
  pick_t       [       NUM_CLASSES-1:0]                         class_next_pick;
  logic        [       NUM_CLASSES-1:0]                         class_next_last;
  logic        [       NUM_CLASSES-1:0]                         class_second_own;
  logic        [       NUM_CLASSES-1:0][       NUM_CLASSES-1:0] class_next_request;
  logic        [                   4:0][                   7:0] area_end_after;
  // Signed distances from the write position, so the window's end is compared without a sum
  logic        [                   4:0][                   7:0] area_gap_after;
  fit_t        [       NUM_CLASSES-1:0][                   1:0] class_fit;
  fit_t                                                         fit;
  logic        [                   7:0]                         fit_window;
  logic signed [                   7:0]                         fit_span;
  logic        [                   7:0]                         fit_head;
  logic        [                   7:0]                         fit_start;
  logic        [                   7:0]                         fit_gap;
  logic        [                   7:0]                         fit_limit;
  logic        [                   7:0]                         fit_records;
  logic                                                         fit_records_full;
  logic                                                         fit_trap;
  logic                                                         fit_mergeable;
  logic                                                         fit_defer;
  logic                                                         fit_next_fits;
  logic                                                         fit_ends_at_area;
  logic                                                         fit_room_short;
  logic                                                         fit_whole_checks;
  logic                                                         fit_next_whole;
  logic                                                         fit_full_beat;
  logic                                                         fit_within_limit;
  logic                                                         fit_window_any;
  logic                                                         fit_window_past_head;
  logic                                                         fit_room_any;
  logic                                                         fit_room_past_head;
  logic signed [                   7:0]                         limit_gap;
  logic signed [                   7:0]                         segment_gap;
  logic        [                   7:0]                         timeout_limit;
  logic                                                         timed_out_q;
  logic                                                         timed_out_d;

  logic        [                   7:0]                         place;
  logic        [                   7:0]                         place_end;
  logic                                                         split_fits;
  logic                                                         pop_head;
  logic                                                         pop_second;
  logic                                                         second_valid;
  logic        [       CLASS_WIDTH-1:0]                         second_class;
  logic        [DWORD_OFFSET_WIDTH-1:0]                         placed_first;
  logic        [DWORD_OFFSET_WIDTH-1:0]                         placed_second;
  logic        [       CLASS_WIDTH-1:0]                         second_source;
  logic                                                         place_any;
  logic                                                         place_past_head;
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
      class_second_own[c] = class_merge[c] || class_next_pick[c].class_index == CLASS_WIDTH'(c);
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
    room        = (limit_gap > 0) ? limit_gap : 8'd0;
  end

  // Fit of every class's window, with and without a start record, ready before the choice
  always_comb begin
    class_fit = '0;
    fit_limit = limit_gap;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      for (int unsigned s = 0; s < 2; s++) begin
        fit_window = class_window_dwords[c];
        fit_span = class_window_dwords[c];
        fit_head = class_head_dwords[c];
        fit_start = area_gap_after[s];
        fit_gap = area_gap_after[3'(s)+3'd1+3'(class_end_abort[c])];
        fit_records = records_held + 8'(s) + (class_end_abort[c] ? 8'd2 : 8'd1);
        fit_records_full = fit_records > 8'(SEGMENT_START_RECORDS);
        fit_trap = (fit_gap - fit_window == 8'd1) && (2'(fit_records) == 2'd0);
        fit_mergeable = class_next_pick[c].found && !class_merge[c] && !class_next_last[c]
            && !fit_records_full;
        // The last beat of a message waits a cycle so that it can share a window with another
        // class's head, which covers the dword that its records would leave
        fit_defer = fit_trap && class_merge[c] && class_next_pick[c].found
            && class_next_pick[c].class_index != CLASS_WIDTH'(c) && !class_next_last[c]
            && !fit_records_full;
        fit_next_fits = limit_gap > fit_span;
        fit_ends_at_area = fit_window == fit_gap;
        fit_room_short = room + 8'd1 < fit_window;
        fit_whole_checks = fit_ends_at_area || fit_records_full || (fit_mergeable && fit_next_fits)
            || !fit_trap || fit_defer;
        fit_next_whole = !fit_ends_at_area && !fit_records_full && fit_mergeable && fit_next_fits
            && $signed(fit_gap) - fit_span >= 8'sd8 && limit_gap - fit_span >= 8'sd8;
        fit_full_beat = 1'b0;
        fit_within_limit = 1'b0;
        class_fit[c][s].past_start = fit_span > $signed(fit_start);
        class_fit[c][s].ends_past_records = fit_span > $signed(fit_gap);
        class_fit[c][s].split_continued = segment_gap <= fit_span;
        class_fit[c][s].split_new = fit_window >= 8'd2;

        // Which skid beats the window empties
        if (room == 8'd0) begin
          class_fit[c][s].pop_head   = 2'b00;
          class_fit[c][s].pop_second = 2'b00;
        end else if (!class_ends[c] || class_fit[c][s].past_start) begin
          class_fit[c][s].pop_head = {2{fit_start >= fit_head && room >= fit_head}};
          class_fit[c][s].pop_second = {
            2{class_merge[c] && fit_start >= fit_window && room >= fit_window}
          };
        end else if (class_fit[c][s].ends_past_records) begin
          class_fit[c][s].pop_head   = {2{fit_room_short ? room >= fit_head : class_merge[c]}};
          class_fit[c][s].pop_second = 2'b00;
        end else if (fit_span > limit_gap) begin
          class_fit[c][s].pop_head   = {2{room >= fit_head}};
          class_fit[c][s].pop_second = 2'b00;
        end else begin
          class_fit[c][s].pop_head = {fit_whole_checks || !fit_mergeable, fit_whole_checks};
          if (class_merge[c]) begin
            class_fit[c][s].pop_second = {
              fit_ends_at_area || fit_records_full || !fit_trap || !fit_defer,
              fit_ends_at_area || fit_records_full || !fit_trap
            };
          end else begin
            class_fit[c][s].pop_second = {2{fit_next_whole}};
          end
        end

        // Where it ends and how many dwords it places. Whether it places any and whether it
        // reaches into the second beat are taken from the bound that it stops at, in parallel
        // with the count, because the pops wait for them.
        fit_window_any = fit_window != '0;
        fit_window_past_head = fit_window > fit_head;
        fit_room_any = room != '0;
        fit_room_past_head = room > fit_head;
        if (room == 8'd0) begin
          class_fit[c][s].fit_case = FIT_STALL;
        end else if (!class_ends[c] || class_fit[c][s].past_start) begin
          class_fit[c][s].fit_case = FIT_GOES_ON;
          if (fit_window < fit_start) begin
            class_fit[c][s].place = (fit_window < room) ? fit_window : room;
          end else begin
            class_fit[c][s].place = (fit_start < room) ? fit_start : room;
          end
          class_fit[c][s].place_any = fit_window_any && fit_start != '0 && fit_room_any;
          class_fit[c][s].place_past_head = fit_window_past_head && fit_start > fit_head
              && fit_room_past_head;
          class_fit[c][s].fills = fit_window >= fit_start && room >= fit_start;
        end else if (class_fit[c][s].ends_past_records) begin
          if (fit_room_short) begin
            class_fit[c][s].fit_case = FIT_TRIM_TO_ROOM;
            class_fit[c][s].place = room;
            class_fit[c][s].place_any = fit_room_any;
            class_fit[c][s].place_past_head = fit_room_past_head;
          end else begin
            class_fit[c][s].fit_case = FIT_TRIM;
            class_fit[c][s].place = fit_window - 8'd1;
            class_fit[c][s].place_any = fit_window != 8'd1;
            class_fit[c][s].place_past_head = fit_window - 8'd1 > fit_head;
          end
        end else if (fit_span > limit_gap) begin
          class_fit[c][s].fit_case = FIT_LIMIT;
          class_fit[c][s].place = room;
          class_fit[c][s].place_any = fit_room_any;
          class_fit[c][s].place_past_head = fit_room_past_head;
        end else if (fit_ends_at_area || fit_records_full) begin
          class_fit[c][s].fit_case = fit_ends_at_area ? FIT_AREA : FIT_RECORDS_FULL;
          class_fit[c][s].place = fit_window;
          class_fit[c][s].place_any = fit_window_any;
          class_fit[c][s].place_past_head = fit_window_past_head;
        end else if (fit_mergeable && fit_next_fits) begin
          // The next head fills the window up to a full beat, the area end or the limit
          fit_full_beat = BEAT_DWORDS_8 < fit_gap - fit_window;
          fit_within_limit = fit_full_beat ? BEAT_DWORDS_8 < fit_limit - fit_window
              : fit_gap - fit_window < fit_limit - fit_window;
          class_fit[c][s].fit_case = FIT_MERGE;
          if (!fit_within_limit) begin
            class_fit[c][s].place = fit_limit;
            class_fit[c][s].place_any = fit_limit != '0;
            class_fit[c][s].place_past_head = fit_limit > fit_head;
            class_fit[c][s].fills = fit_limit == fit_gap;
          end else if (fit_full_beat) begin
            class_fit[c][s].place = fit_window + BEAT_DWORDS_8;
            class_fit[c][s].place_any = fit_window + BEAT_DWORDS_8 != '0;
            class_fit[c][s].place_past_head = fit_window + BEAT_DWORDS_8 > fit_head;
            class_fit[c][s].fills = fit_window + BEAT_DWORDS_8 == fit_gap;
          end else begin
            class_fit[c][s].place = fit_gap;
            class_fit[c][s].place_any = fit_gap != '0;
            class_fit[c][s].place_past_head = fit_gap > fit_head;
            class_fit[c][s].fills = 1'b1;
          end
        end else if (fit_defer) begin
          class_fit[c][s].fit_case = FIT_DEFER;
          class_fit[c][s].place = fit_head;
          class_fit[c][s].place_any = fit_head != '0;
        end else if (fit_trap && fit_mergeable) begin
          class_fit[c][s].fit_case = FIT_TRAP_WAIT;
        end else begin
          class_fit[c][s].fit_case = fit_trap ? FIT_TRAP : FIT_END;
          class_fit[c][s].place = fit_window;
          class_fit[c][s].place_any = fit_window_any;
          class_fit[c][s].place_past_head = fit_window_past_head;
        end
        class_fit[c][s].place_end = write_position + class_fit[c][s].place;
      end
    end
  end

  always_comb begin
    fill_d          = fill_q;
    write_d         = write_q;
    records_d       = records_q;
    open_d          = open_q;
    current_d       = current_q;
    segment_start_d = segment_start_q;
    offset_d        = offset_q;
    previous_d      = previous_q;
    force_d         = force_q;
    force_class_d   = force_class_q;
    pop_count       = '0;

    do_place        = 1'b0;
    chosen_class    = current_q;
    start_record    = 1'b0;
    continues       = 1'b0;
    patch           = 1'b0;
    place           = '0;
    place_end       = write_position;
    place_any       = 1'b0;
    place_past_head = 1'b0;
    second_valid    = 1'b0;
    second_class    = current_q;
    record_count    = '0;
    records         = '0;
    close           = 1'b0;
    close_end       = write_q;
    message_end     = 1'b0;
    limit_stall     = 1'b0;
    area_end_pause  = area_end_after[2];
    area_end_pad    = area_end_after[3];

    head_dwords     = '0;
    window_dwords   = '0;
    merge_same      = 1'b0;
    ends            = 1'b0;
    end_abort       = 1'b0;
    window_end      = '0;
    split_fits      = 1'b0;
    pop_head        = 1'b0;
    pop_second      = 1'b0;
    next_pick       = '0;
    fit             = '0;

    // What to do this cycle
    if (open_q) begin
      if (head_valid[current_q]) begin
        do_place     = 1'b1;
        chosen_class = current_q;
        continues    = 1'b1;
      end else if (timed_out_q && fresh) begin
        // A start record pauses the open segment without data
        if (other_pick.found) begin
          do_place     = 1'b1;
          chosen_class = other_pick.class_index;
          start_record = 1'b1;
        end
      end else if (timed_out_q) begin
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
      end else if (timed_out_q && can_close) begin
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
      fit             = class_fit[chosen_class][start_record];
      head_dwords     = class_head_dwords[chosen_class];
      merge_same      = class_merge[chosen_class];
      window_dwords   = class_window_dwords[chosen_class];
      ends            = class_ends[chosen_class];
      end_abort       = class_end_abort[chosen_class];
      window_end      = write_position + window_dwords;
      next_pick       = class_next_pick[chosen_class];
      split_fits      = continues ? fit.split_continued : fit.split_new;
      pop_head        = fit.pop_head[split_fits];
      pop_second      = fit.pop_second[split_fits];
      place           = fit.place;
      place_end       = fit.place_end;
      place_any       = fit.place_any;
      place_past_head = fit.place_past_head;
      if (merge_same) begin
        second_valid = 1'b1;
        second_class = chosen_class;
      end

      case (fit.fit_case)
        FIT_STALL: begin
          limit_stall = 1'b1;
        end
        FIT_GOES_ON: begin
          // The message goes on past this window or past the flit
          close = fit.fills;
        end
        FIT_TRIM: begin
          // The end fits only without its records: pause a dword early and carry it
          records[record_count[1:0]] = make_record(chosen_class, RECORD_PAUSE);
          record_count = record_count + 3'd1;
          records[record_count[1:0]] = make_record(chosen_class, 6'(place_end - 8'd1));
          record_count = record_count + 3'd1;
          close = 1'b1;
        end
        FIT_AREA: begin
          if (end_abort) begin
            records[record_count[1:0]] = make_record(chosen_class, RECORD_ABORT);
            record_count = record_count + 3'd1;
          end
          records[record_count[1:0]] = make_record(chosen_class, 6'(window_end - 8'd1));
          record_count = record_count + 3'd1;
          message_end = ~end_abort;
          close = 1'b1;
        end
        FIT_RECORDS_FULL: begin
          if (end_abort) begin
            records[record_count[1:0]] = make_record(chosen_class, RECORD_ABORT);
            record_count = record_count + 3'd1;
          end
          records[record_count[1:0]] = make_record(chosen_class, 6'(window_end - 8'd1));
          record_count = record_count + 3'd1;
          message_end = ~end_abort;
        end
        FIT_MERGE: begin
          // Tail of one message and head of the next in one cycle
          second_valid = 1'b1;
          second_class = next_pick.class_index;
          if (end_abort) begin
            records[record_count[1:0]] = make_record(chosen_class, RECORD_ABORT);
            record_count = record_count + 3'd1;
          end
          records[record_count[1:0]] = make_record(next_pick.class_index, 6'(window_end - 8'd1));
          record_count = record_count + 3'd1;
          message_end = ~end_abort;
          close = fit.fills;
        end
        FIT_TRAP_WAIT: begin
          // The next head can cover the last dword once the old flit moves on
          limit_stall = 1'b1;
        end
        FIT_TRAP: begin
          if (split_fits) begin
            // One dword would be left that no record can pad: split the last dword off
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
          end else begin
            // A one-dword segment cannot end here: pad the flit and send it next time
            place           = '0;
            place_end       = write_position;
            place_any       = 1'b0;
            place_past_head = 1'b0;
            patch           = 1'b0;
            if (can_close) begin
              records[record_count[1:0]] = make_record(current_q, RECORD_PAD);
              record_count = record_count + 3'd1;
              close = 1'b1;
            end
          end
        end
        FIT_END: begin
          if (end_abort) begin
            records[record_count[1:0]] = make_record(chosen_class, RECORD_ABORT);
            record_count = record_count + 3'd1;
          end
          records[record_count[1:0]] = make_record(
              next_pick.found ? next_pick.class_index : chosen_class, 6'(window_end - 8'd1));
          record_count = record_count + 3'd1;
          message_end = ~end_abort;
        end
        default: begin
          // Placed without records, up to the room under the limit or the head of a last beat
          // that waits
        end
      endcase
    end

    // Pieces taken from the skid buffers. A second piece comes from the chosen class when its
    // next beat is merged and from the next candidate otherwise, which is known before the case.
    placed_first  = DWORD_OFFSET_WIDTH'(place_past_head ? head_dwords : place);
    placed_second = DWORD_OFFSET_WIDTH'(place - head_dwords);
    second_source = merge_same ? chosen_class : next_pick.class_index;
    if (place_any) begin
      if (pop_head) begin
        pop_count[chosen_class] = 2'd1;
        offset_d[chosen_class]  = '0;
      end else begin
        offset_d[chosen_class] = offset_q[chosen_class] + placed_first;
      end
      if (second_valid && place_past_head) begin
        if (pop_second) begin
          pop_count[second_source] = pop_count[second_source] + 2'd1;
          offset_d[second_source]  = '0;
        end else begin
          offset_d[second_source] = placed_second;
        end
      end
    end

    // Segment state
    if (do_place && (place_any || record_count != '0)) begin
      if (!continues) begin
        previous_d = chosen_class;
      end
      if (start_record && force_q) begin
        force_d = 1'b0;
      end
      if (record_count != '0 && !(ends && fit.past_start)) begin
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
      if (ends && !fit.past_start && fit.ends_past_records && record_count != '0) begin
        force_d       = 1'b1;
        force_class_d = chosen_class;
      end
    end

    // Start record goes in front of the records of the window
    if (start_record && (place_any || record_count != '0)) begin
      for (int unsigned r = RECORDS_PER_CYCLE - 1; r >= 1; r--) begin
        records[r] = records[r-1];
      end
      records[0]   = make_record(chosen_class, RECORD_START);
      record_count = record_count + 3'd1;
    end
    if (!(place_any || record_count != '0)) begin
      patch = 1'b0;
    end

    if (close) begin
      close_end = POSITION_WIDTH'(place_end);
      fill_d    = ~fill_q;
      write_d   = '0;
      records_d = '0;
      if (open_d) begin
        segment_start_d = '0;
      end
    end else begin
      write_d   = 6'(place_end);
      records_d = 4'(records_held + 8'(record_count));
    end
  end

  // Plan for the flit buffer
  // The second piece's source is taken from the chosen class alone, not from the fit, so the
  // flit buffer's capture select is ready early. A window that ends in its first piece never
  // reads the beat captured for the second.
  always_comb begin
    plan                = '0;
    plan.valid          = place_any || (record_count != '0) || close || patch;
    plan.buffer         = fill_q;
    plan.first_class    = chosen_class;
    plan.first_offset   = offset_q[chosen_class];
    plan.first_dwords   = DWORD_COUNT_WIDTH'(head_dwords);
    plan.second_class   = class_next_pick[chosen_class].class_index;
    plan.second_entry   = class_second_own[chosen_class];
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

  // Pause timer
  // The time-out is registered from the timer's next value, so its compare stays out of the
  // plan. Both possible compares are made from idle_q, and the plan only selects one.
  assign timeout_limit = (pause_timeout == 8'd0) ? 8'd1 : pause_timeout;

  always_comb begin
    if (plan.valid && (place_any || close || record_count != '0)) begin
      idle_d      = '0;
      timed_out_d = 1'b0;
    end else if (limit_stall || idle_q == '1) begin
      idle_d      = idle_q;
      timed_out_d = idle_q >= timeout_limit;
    end else begin
      idle_d      = idle_q + 1'b1;
      timed_out_d = 9'(idle_q) + 9'd1 >= 9'(timeout_limit);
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
  // flit, so they keep one copy. A flipped time-out is loaded again from the timer a cycle later.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      previous_q  <= CLASS_WIDTH'(NUM_CLASSES - 1);
      idle_q      <= '0;
      timed_out_q <= 1'b0;
    end else begin
      previous_q  <= previous_d;
      idle_q      <= idle_d;
      timed_out_q <= timed_out_d;
    end
  end

endmodule
