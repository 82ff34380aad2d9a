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
  logic                                                     fill_q;
  logic    [    POSITION_WIDTH-1:0]                         write_q;
  logic    [RECORD_COUNT_WIDTH-1:0]                         records_q;
  logic                                                     open_q;
  logic    [       CLASS_WIDTH-1:0]                         current_q;
  logic    [    POSITION_WIDTH-1:0]                         segment_start_q;
  logic    [       NUM_CLASSES-1:0][DWORD_OFFSET_WIDTH-1:0] offset_q;
  logic    [       CLASS_WIDTH-1:0]                         previous_q;
  logic    [                   7:0]                         idle_q;
  logic                                                     force_q;
  logic    [       CLASS_WIDTH-1:0]                         force_class_q;

  logic                                                     fill_d;
  logic    [    POSITION_WIDTH-1:0]                         write_d;
  logic    [RECORD_COUNT_WIDTH-1:0]                         records_d;
  logic                                                     open_d;
  logic    [       CLASS_WIDTH-1:0]                         current_d;
  logic    [    POSITION_WIDTH-1:0]                         segment_start_d;
  logic    [       NUM_CLASSES-1:0][DWORD_OFFSET_WIDTH-1:0] offset_d;
  logic    [       CLASS_WIDTH-1:0]                         previous_d;
  logic    [                   7:0]                         idle_d;
  logic                                                     force_d;
  logic    [       CLASS_WIDTH-1:0]                         force_class_d;

  // Working values
  logic    [       NUM_CLASSES-1:0]                         head_valid;
  logic    [                   7:0]                         w;
  logic    [                   7:0]                         n;
  logic                                                     fresh;
  logic                                                     fill_full;
  logic    [                   7:0]                         limit_end;
  logic                                                     can_close;
  logic                                                     timed_out;
  pick_t                                                    other_pick;
  pick_t                                                    any_pick;
  pick_t                                                    next_pick;
  logic    [       NUM_CLASSES-1:0]                         next_request;
  logic                                                     next_last;

  logic                                                     do_place;
  logic    [       CLASS_WIDTH-1:0]                         a;
  logic                                                     start_record;
  logic                                                     continues;
  logic    [                   7:0]                         n0;
  logic    [                   7:0]                         k0;
  logic    [                   7:0]                         k1;
  logic    [                   7:0]                         total;
  logic                                                     merge_same;
  logic                                                     ends;
  logic                                                     end_abort;
  logic    [                   7:0]                         n1;
  logic    [                   7:0]                         e0;
  logic    [                   7:0]                         e1;
  logic    [                   7:0]                         e2;
  logic    [                   7:0]                         e3;
  logic    [                   7:0]                         wend;
  logic    [                   7:0]                         room;
  logic    [                   7:0]                         segment_q;
  logic                                                     trap;
  logic                                                     next_mergeable;
  logic    [                   7:0]                         next_dwords;

  logic    [                   7:0]                         place;
  logic                                                     second_valid;
  logic    [       CLASS_WIDTH-1:0]                         second_class;
  logic    [                   7:0]                         second_dwords;
  logic    [                   7:0]                         placed_first;
  logic    [                   7:0]                         placed_second;
  logic    [                   2:0]                         record_count;
  record_t [ RECORDS_PER_CYCLE-1:0]                         records;
  logic                                                     close;
  logic    [    POSITION_WIDTH-1:0]                         close_end;
  logic                                                     patch;
  logic                                                     message_end;
  logic                                                     limit_stall;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      head_valid[c] = entry_valid[c][0];
    end
    w         = 8'(write_q);
    n         = 8'(records_q);
    fresh     = (write_q == '0) && (records_q == '0);
    fill_full = buffer_full[fill_q];
    // The buffer still being sent can take dwords of beats already taken
    if (!fill_full) begin
      limit_end = AREA_DWORDS;
    end else if (present_buffer != fill_q || present_beat == '0) begin
      limit_end = 8'd0;
    end else begin
      limit_end = {2'b00, present_beat, 3'b000} - 8'd2;
    end
    can_close  = ~fill_full;
    timed_out  = idle_q >= ((pause_timeout == 8'd0) ? 8'd1 : pause_timeout);
    other_pick = round_robin(head_valid & ~(NUM_CLASSES'(1) << current_q), previous_q);
    any_pick   = round_robin(head_valid, previous_q);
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
    a               = current_q;
    start_record    = 1'b0;
    continues       = 1'b0;
    patch           = 1'b0;
    place           = '0;
    second_valid    = 1'b0;
    second_class    = current_q;
    second_dwords   = '0;
    record_count    = '0;
    records         = '0;
    close           = 1'b0;
    close_end       = write_q;
    message_end     = 1'b0;
    limit_stall     = 1'b0;
    e2              = area_end8(6'(n + 8'd2));
    e3              = area_end8(6'(n + 8'd3));

    n0              = '0;
    k0              = '0;
    k1              = '0;
    total           = '0;
    merge_same      = 1'b0;
    ends            = 1'b0;
    end_abort       = 1'b0;
    n1              = '0;
    e0              = '0;
    e1              = '0;
    wend            = '0;
    room            = '0;
    segment_q       = '0;
    trap            = 1'b0;
    next_request    = '0;
    next_pick       = '0;
    next_last       = 1'b0;
    next_mergeable  = 1'b0;
    next_dwords     = '0;

    // What to do this cycle
    if (open_q) begin
      if (head_valid[current_q]) begin
        do_place  = 1'b1;
        a         = current_q;
        continues = 1'b1;
      end else if (timed_out && fresh) begin
        // A start record pauses the open segment without data
        if (other_pick.found) begin
          do_place     = 1'b1;
          a            = other_pick.class_index;
          start_record = 1'b1;
        end
      end else if (timed_out) begin
        if (other_pick.found && n + 8'd2 <= 8'(SEGMENT_START_RECORDS)
            && ((w == e2) ? can_close : !(e2 - w == 8'd1 && 2'(n + 8'd2) == 2'd0))) begin
          // Pause and hand the rest of the flit to another class
          records[record_count[1:0]] = make_record(current_q, RECORD_PAUSE);
          record_count = record_count + 3'd1;
          records[record_count[1:0]] = make_record(other_pick.class_index, 6'(w - 8'd1));
          record_count = record_count + 3'd1;
          open_d = 1'b0;
          if (w == e2) begin
            close = 1'b1;
          end
        end else if (can_close) begin
          // Nothing else to send: close the flit early
          open_d = 1'b0;
          close  = 1'b1;
          if (w == e2) begin
            records[record_count[1:0]] = make_record(current_q, RECORD_PAUSE);
            record_count = record_count + 3'd1;
            records[record_count[1:0]] = make_record(current_q, 6'(w - 8'd1));
            record_count = record_count + 3'd1;
          end else if (w < e3) begin
            records[record_count[1:0]] = make_record(current_q, RECORD_PAUSE);
            record_count = record_count + 3'd1;
            records[record_count[1:0]] = make_record(current_q, 6'(w - 8'd1));
            record_count = record_count + 3'd1;
            records[record_count[1:0]] = make_record(current_q, RECORD_PAD);
            record_count = record_count + 3'd1;
          end else begin
            // A pad would leave no dword to pad, so the last dword gets its own segment
            records[record_count[1:0]] = make_record(current_q, RECORD_PAUSE);
            record_count = record_count + 3'd1;
            records[record_count[1:0]] = make_record(current_q, 6'(w - 8'd2));
            record_count = record_count + 3'd1;
            records[record_count[1:0]] = make_record(current_q, RECORD_PAUSE);
            record_count = record_count + 3'd1;
            records[record_count[1:0]] = make_record(current_q, 6'(w - 8'd1));
            record_count = record_count + 3'd1;
          end
        end
      end
    end else if (!fresh) begin
      // A position record waits for the class of the next segment
      if (n > 8'(SEGMENT_START_RECORDS)) begin
        if (can_close) begin
          records[record_count[1:0]] = make_record(current_q, RECORD_PAD);
          record_count = record_count + 3'd1;
          close = 1'b1;
        end
      end else if (any_pick.found) begin
        do_place = 1'b1;
        a        = any_pick.class_index;
        patch    = 1'b1;
      end else if (timed_out && can_close) begin
        records[record_count[1:0]] = make_record(current_q, RECORD_PAD);
        record_count = record_count + 3'd1;
        close = 1'b1;
      end
    end else if (force_q) begin
      if (head_valid[force_class_q]) begin
        do_place     = 1'b1;
        a            = force_class_q;
        start_record = 1'b1;
      end
    end else if (any_pick.found) begin
      do_place     = 1'b1;
      a            = any_pick.class_index;
      start_record = 1'b1;
    end

    // Window of class a
    if (do_place) begin
      n0         = n + 8'(start_record);
      k0         = 8'(entry_info[a][0].dwords) - 8'(offset_q[a]);
      merge_same = ~entry_info[a][0].last & entry_valid[a][1];
      k1         = 8'(entry_info[a][1].dwords);
      total      = k0 + (merge_same ? k1 : 8'd0);
      ends       = entry_info[a][0].last | (merge_same & entry_info[a][1].last);
      end_abort  = entry_info[a][0].last ? entry_info[a][0].aborted : entry_info[a][1].aborted;
      n1         = n0 + (end_abort ? 8'd2 : 8'd1);
      e0         = area_end8(6'(n0));
      e1         = area_end8(6'(n1));
      wend       = w + total;
      room       = (limit_end > w) ? limit_end - w : 8'd0;
      segment_q  = continues ? 8'(segment_start_q) : w;
      if (merge_same) begin
        second_valid  = 1'b1;
        second_class  = a;
        second_dwords = k1;
      end

      // Candidate for the next segment, placed behind a message end
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        next_request[c] = (CLASS_WIDTH'(c) == a) ? entry_valid[a][1] : entry_valid[c][0];
      end
      next_pick = round_robin(next_request, a);
      next_last = (next_pick.class_index == a) ? entry_info[a][1].last
          : entry_info[next_pick.class_index][0].last;
      next_mergeable = next_pick.found && !merge_same && !next_last
          && n1 <= 8'(SEGMENT_START_RECORDS);
      trap = (e1 - wend == 8'd1) && (2'(n1) == 2'd0);

      if (room == 8'd0) begin
        limit_stall = 1'b1;
      end else if (!ends || wend > e0) begin
        // The message goes on past this window or past the flit
        place = min8(min8(total, e0 - w), room);
        if (w + place == e0) begin
          close = 1'b1;
        end
      end else if (wend > e1) begin
        // The end fits only without its records: pause a dword early and carry it
        if (room + 8'd1 < total) begin
          place = room;
        end else begin
          place = total - 8'd1;
          records[record_count[1:0]] = make_record(a, RECORD_PAUSE);
          record_count = record_count + 3'd1;
          records[record_count[1:0]] = make_record(a, 6'(w + place - 8'd1));
          record_count = record_count + 3'd1;
          close = 1'b1;
        end
      end else if (wend > limit_end) begin
        place = room;
      end else if (wend == e1) begin
        place = total;
        if (end_abort) begin
          records[record_count[1:0]] = make_record(a, RECORD_ABORT);
          record_count = record_count + 3'd1;
        end
        records[record_count[1:0]] = make_record(a, 6'(wend - 8'd1));
        record_count = record_count + 3'd1;
        message_end = ~end_abort;
        close = 1'b1;
      end else if (n1 > 8'(SEGMENT_START_RECORDS)) begin
        place = total;
        if (end_abort) begin
          records[record_count[1:0]] = make_record(a, RECORD_ABORT);
          record_count = record_count + 3'd1;
        end
        records[record_count[1:0]] = make_record(a, 6'(wend - 8'd1));
        record_count = record_count + 3'd1;
        message_end = ~end_abort;
      end else if (next_mergeable && limit_end > wend) begin
        // Tail of one message and head of the next in one cycle
        next_dwords   = min8(min8(BEAT_DWORDS_8, e1 - wend), limit_end - wend);
        place         = total + next_dwords;
        second_valid  = 1'b1;
        second_class  = next_pick.class_index;
        second_dwords = BEAT_DWORDS_8;
        if (end_abort) begin
          records[record_count[1:0]] = make_record(a, RECORD_ABORT);
          record_count = record_count + 3'd1;
        end
        records[record_count[1:0]] = make_record(next_pick.class_index, 6'(wend - 8'd1));
        record_count = record_count + 3'd1;
        message_end = ~end_abort;
        if (wend + next_dwords == e1) begin
          close = 1'b1;
        end
      end else if (trap && next_mergeable) begin
        // The next head can cover the last dword once the old flit moves on
        limit_stall = 1'b1;
      end else if (trap && segment_q + 8'd2 <= wend) begin
        // One dword would be left that no record can pad: split the last dword off
        place = total;
        records[record_count[1:0]] = make_record(a, RECORD_PAUSE);
        record_count = record_count + 3'd1;
        records[record_count[1:0]] = make_record(a, 6'(wend - 8'd2));
        record_count = record_count + 3'd1;
        if (end_abort) begin
          records[record_count[1:0]] = make_record(a, RECORD_ABORT);
          record_count = record_count + 3'd1;
        end
        records[record_count[1:0]] = make_record(a, 6'(wend - 8'd1));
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
        place = total;
        if (end_abort) begin
          records[record_count[1:0]] = make_record(a, RECORD_ABORT);
          record_count = record_count + 3'd1;
        end
        records[record_count[1:0]] =
            make_record(next_pick.found ? next_pick.class_index : a, 6'(wend - 8'd1));
        record_count = record_count + 3'd1;
        message_end = ~end_abort;
      end
    end

    // Pieces taken from the skid buffers
    placed_first  = min8(place, k0);
    placed_second = place - placed_first;
    if (place != '0) begin
      if (placed_first == k0) begin
        pop_count[a] = 2'd1;
        offset_d[a]  = '0;
      end else begin
        offset_d[a] = offset_q[a] + DWORD_OFFSET_WIDTH'(placed_first);
      end
      if (second_valid && placed_second != '0) begin
        if (placed_second == second_dwords) begin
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
        previous_d = a;
      end
      if (start_record && force_q) begin
        force_d = 1'b0;
      end
      if (record_count != '0 && !(ends && wend > e0)) begin
        if (second_valid && !merge_same) begin
          open_d          = 1'b1;
          current_d       = second_class;
          segment_start_d = 6'(wend);
          previous_d      = second_class;
        end else begin
          open_d    = 1'b0;
          current_d = a;
        end
      end else begin
        open_d    = 1'b1;
        current_d = a;
        if (!continues) begin
          segment_start_d = 6'(w);
        end
      end
      if (ends && wend <= e0 && wend > e1 && record_count != '0) begin
        force_d       = 1'b1;
        force_class_d = a;
      end
    end

    // Start record goes in front of the records of the window
    if (start_record && (place != '0 || record_count != '0)) begin
      for (int unsigned r = RECORDS_PER_CYCLE - 1; r >= 1; r--) begin
        records[r] = records[r-1];
      end
      records[0]   = make_record(a, RECORD_START);
      record_count = record_count + 3'd1;
    end
    if (!(place != '0 || record_count != '0)) begin
      patch = 1'b0;
    end

    if (close) begin
      close_end = POSITION_WIDTH'(w + place);
      fill_d    = ~fill_q;
      write_d   = '0;
      records_d = '0;
      if (open_d) begin
        segment_start_d = '0;
      end
    end else begin
      write_d   = 6'(w + place);
      records_d = 4'(n + 8'(record_count));
    end
  end

  // Plan for the flit buffer
  always_comb begin
    plan                = '0;
    plan.valid          = (place != '0) || (record_count != '0) || close || patch;
    plan.buffer         = fill_q;
    plan.first_class    = a;
    plan.first_offset   = offset_q[a];
    plan.first_dwords   = DWORD_COUNT_WIDTH'(k0);
    plan.second_class   = second_class;
    plan.second_entry   = second_valid && (second_class == a);
    plan.write_start    = write_q;
    plan.write_dwords   = WINDOW_COUNT_WIDTH'(place);
    plan.record_base    = records_q;
    plan.record_count   = record_count;
    plan.records        = records;
    plan.patch          = patch;
    plan.patch_index    = records_q - 1'b1;
    plan.patch_class    = a;
    plan.message_end    = message_end;
    plan.close          = close;
    plan.close_records  = 4'(n + 8'(record_count));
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

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fill_q          <= 1'b0;
      write_q         <= '0;
      records_q       <= '0;
      open_q          <= 1'b0;
      current_q       <= '0;
      segment_start_q <= '0;
      offset_q        <= '0;
      previous_q      <= CLASS_WIDTH'(NUM_CLASSES - 1);
      idle_q          <= '0;
      force_q         <= 1'b0;
      force_class_q   <= '0;
    end else begin
      fill_q          <= fill_d;
      write_q         <= write_d;
      records_q       <= records_d;
      open_q          <= open_d;
      current_q       <= current_d;
      segment_start_q <= segment_start_d;
      offset_q        <= offset_d;
      previous_q      <= previous_d;
      idle_q          <= idle_d;
      force_q         <= force_d;
      force_class_q   <= force_class_d;
    end
  end

endmodule
