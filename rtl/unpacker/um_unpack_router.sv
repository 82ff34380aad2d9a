// Message router of the unpacker.
// Each class keeps its open message's first row, the row being filled and one word (two rows)
// of staging. Pieces from the walker are rotated onto the fill position of their class, and a
// word goes to the write queue when its upper row is full or when a message ends in it, with a
// mask for the rows that are new. The two pieces of a cycle may belong to one class, the second
// then opening the message after the first. Length and credit are checked per piece, and an
// aborted message, or every open message after a fatal error, rolls its class back to the
// message's first row, so its rows are simply reused. Every dword carries the parity of its two
// 16-bit groups through the rotation and the staging rows, and each word write gets a parity bit
// over its other fields.
module um_unpack_router
  import um_pkg::*;
  import um_unpack_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    // Pieces from the walker
    input  logic                                                        in_valid,
    input  logic         [       BEAT_WIDTH-1:0]                        in_window,
    input  logic         [BEAT_PARITY_WIDTH-1:0]                        in_window_parity,
    input  piece_t                                                      in_piece_a,
    input  piece_t                                                      in_piece_b,
    input  logic                                                        in_malformed,
    input  logic                                                        in_no_message,
    input  logic         [   FLIT_TAG_WIDTH-1:0]                        in_flit_tag,
    output logic                                                        accept_all,
    output logic                                                        accept_a_only,
    // Control
    input  logic                                                        stopped,
    input  logic                                                        drop_open,
    // Rows past the verified commits are given back at a session restart
    input  logic                                                        session_restart,
    input  logic         [      NUM_CLASSES-1:0][ROW_POINTER_WIDTH-1:0] committed_end,
    input  logic         [      NUM_CLASSES-1:0][  ROW_COUNT_WIDTH-1:0] credit_rows,
    output logic         [      NUM_CLASSES-1:0][                  1:0] rows_opened,
    output logic         [      NUM_CLASSES-1:0][ROW_POINTER_WIDTH-1:0] received_end,
    output fatal_cause_t                                                error,
    // Word writes
    input  logic                                                        queue_has_room,
    output logic         [                  1:0]                        push_valid,
    output word_write_t  [                  1:0]                        push_entry
);

  localparam int unsigned LENGTH_WIDTH = MESSAGE_LENGTH_WIDTH;
  localparam int unsigned TOTAL_WIDTH = SLOT_WIDTH + 1;
  localparam logic [1:0] LOWER_ROW = 2'b01;
  localparam logic [1:0] UPPER_ROW = 2'b10;

  typedef struct packed {
    logic [DWORD_PARITY_WIDTH-1:0] parity;
    logic [31:0]                   bits;
  } dword_t;

  typedef dword_t [ROW_DWORDS-1:0] row_t;

  typedef struct packed {
    logic                         open;
    logic [LENGTH_WIDTH-1:0]      length;
    logic [ROW_POINTER_WIDTH-1:0] start_row;
    logic [ROW_POINTER_WIDTH-1:0] row;
    logic [SLOT_WIDTH-1:0]        fill;
    logic [1:0]                   dirty;
  } class_state_t;

  typedef logic [LENGTH_WIDTH-1:0] length_t;
  typedef logic [1:0] dirty_t;

  typedef struct packed {
    logic                         open;
    logic [ROW_POINTER_WIDTH-1:0] start_row;
    logic [ROW_POINTER_WIDTH-1:0] row;
    logic [SLOT_WIDTH-1:0]        fill;
  } position_t;

  typedef struct packed {
    class_state_t                 next;
    logic                         opens_row;
    logic                         length_error;
    logic                         credit_error;
    logic                         push_first;
    logic                         push_second;
    logic [1:0]                   first_mask;
    row_meta_t [1:0]              first_meta;
    logic                         first_commit;
    logic                         second_commit;
    logic [SLOT_WIDTH-1:0]        last_dwords;
    logic [ROW_POINTER_WIDTH-1:0] commit_pointer;
  } effect_t;

  class_state_t [NUM_CLASSES-1:0]                      state;
  class_state_t [NUM_CLASSES-1:0]                      next_state;
  row_t         [NUM_CLASSES-1:0][1:0]                 staging;

  // Class state registers
  position_t    [NUM_CLASSES-1:0]                      position_next;
  position_t    [NUM_CLASSES-1:0]                      position_q;

  row_t                                                window;
  class_state_t                                        state_a;
  class_state_t                                        state_b;
  effect_t                                             effect_a;
  effect_t                                             effect_b;
  row_t                                                rotated_a;
  row_t                                                rotated_b;
  logic                                                stall;
  logic                                                try_a;
  logic                                                try_b;
  logic                                                bad_a;
  logic                                                bad_b;
  logic                                                apply_a;
  logic                                                apply_b;
  logic                                                defer_b;
  logic         [            1:0]                      pushes_a;
  logic         [            1:0]                      pushes_b;
  logic                                                token_error;
  row_t         [NUM_CLASSES-1:0]                      piece_rows;
  logic         [NUM_CLASSES-1:0][1:0][ROW_DWORDS-1:0] staging_write;
  logic         [NUM_CLASSES-1:0][1:0][ROW_DWORDS-1:0] writes_a;
  logic         [NUM_CLASSES-1:0][1:0][ROW_DWORDS-1:0] writes_b;
  logic         [NUM_CLASSES-1:0]                      takes_a;
  logic         [NUM_CLASSES-1:0]                      takes_b;
  row_t         [            1:0]                      word_a;
  row_t         [            1:0]                      word_b;
  word_write_t                                         first_a;
  word_write_t                                         second_a;
  word_write_t                                         first_b;
  word_write_t                                         second_b;
  logic                                                push_first_a;
  logic                                                push_second_a;
  logic                                                push_first_b;
  logic                                                push_second_b;

  function automatic effect_t evaluate(logic [PIECE_LENGTH_WIDTH-1:0] piece_length, close_e close,
                                       class_state_t current, logic no_credit);
    effect_t                    effect;
    logic    [ TOTAL_WIDTH-1:0] total;
    logic    [LENGTH_WIDTH-1:0] length;
    logic                       upper;
    logic                       completes;
    logic                       spills;
    logic                       ends;
    logic    [             1:0] mask;
    logic                       last_upper;

    total = TOTAL_WIDTH'(current.fill) + piece_length;
    upper = current.row[0];
    completes = total >= TOTAL_WIDTH'(ROW_DWORDS);
    spills = total > TOTAL_WIDTH'(ROW_DWORDS);
    ends = close == CLOSE_END;
    length = (current.open ? current.length : '0) + LENGTH_WIDTH'(piece_length);

    effect.opens_row = current.fill == '0 || spills;
    effect.credit_error = effect.opens_row && no_credit;
    effect.length_error = length > LENGTH_WIDTH'(MAX_MESSAGE_DWORDS) ||
        (ends && length < LENGTH_WIDTH'(MIN_MESSAGE_DWORDS));
    effect.last_dwords = total[SLOT_WIDTH-1:0];
    effect.commit_pointer = current.row + ROW_POINTER_WIDTH'(1) + ROW_POINTER_WIDTH'(spills);

    // Word pushes
    effect.push_second = 1'b0;
    effect.second_commit = 1'b0;
    effect.next.dirty = '0;
    if (!upper) begin
      mask = current.dirty | LOWER_ROW | (spills ? UPPER_ROW : 2'b00);
      effect.push_first = ends;
      effect.first_commit = ends;
      last_upper = spills;
      effect.next.dirty = ends ? 2'b00 : mask;
    end else begin
      mask = current.dirty | UPPER_ROW;
      last_upper = 1'b1;
      if (completes) begin
        effect.push_first = 1'b1;
        effect.first_commit = ends && !spills;
        effect.push_second = ends && spills;
        effect.second_commit = ends && spills;
        effect.next.dirty = (spills && !ends) ? LOWER_ROW : 2'b00;
      end else begin
        effect.push_first   = ends;
        effect.first_commit = ends;
        effect.next.dirty   = ends ? 2'b00 : mask;
      end
    end
    effect.first_mask = mask;
    for (int half = 0; half < 2; half++) begin
      effect.first_meta[half].last   = effect.first_commit && (last_upper == 1'(half));
      effect.first_meta[half].dwords = effect.first_meta[half].last ? total[SLOT_WIDTH-1:0] : '0;
    end

    // Message and row state
    effect.next.fill = ends ? '0 : total[SLOT_WIDTH-1:0];
    effect.next.start_row = current.open ? current.start_row : current.row;
    if (ends) begin
      effect.next.open = 1'b0;
      effect.next.length = '0;
      effect.next.row = effect.commit_pointer;
    end else begin
      effect.next.open = 1'b1;
      effect.next.length = length;
      effect.next.row = current.row + ROW_POINTER_WIDTH'(completes);
    end

    // Abort: nothing is written and the rows are reused
    if (close == CLOSE_ABORT) begin
      effect.push_first = 1'b0;
      effect.push_second = 1'b0;
      effect.first_commit = 1'b0;
      effect.second_commit = 1'b0;
      effect.next.open = 1'b0;
      effect.next.length = '0;
      effect.next.row = effect.next.start_row;
      effect.next.fill = '0;
      effect.next.dirty = '0;
    end
    return effect;
  endfunction

  function automatic logic spills_of(logic [SLOT_WIDTH-1:0] fill,
                                     logic [PIECE_LENGTH_WIDTH-1:0] piece_length);
    return (TOTAL_WIDTH'(fill) + piece_length) > TOTAL_WIDTH'(ROW_DWORDS);
  endfunction

  // Staging dwords that a piece writes: from the fill position of the current row on, and the
  // whole other row when it spills
  function automatic logic [1:0][ROW_DWORDS-1:0] row_writes(
      logic upper, logic [SLOT_WIDTH-1:0] fill, logic spills);
    logic [1:0][ROW_DWORDS-1:0] writes;
    for (int half = 0; half < 2; half++) begin
      for (int slot = 0; slot < ROW_DWORDS; slot++) begin
        if (1'(half) == upper) begin
          writes[half][slot] = SLOT_WIDTH'(slot) >= fill;
        end else begin
          writes[half][slot] = spills;
        end
      end
    end
    return writes;
  endfunction

  // Word of a first write: the staged dwords below the fill position, the piece from there on.
  // A row that the write mask leaves out just carries the piece.
  function automatic row_t [1:0] first_word(row_t [1:0] staged, row_t rotated, logic upper,
                                            logic [SLOT_WIDTH-1:0] fill);
    row_t [1:0] word;
    for (int slot = 0; slot < ROW_DWORDS; slot++) begin
      logic below_fill;
      below_fill = SLOT_WIDTH'(slot) < fill;
      word[0][slot] = (upper || below_fill) ? staged[0][slot] : rotated[slot];
      word[1][slot] = (upper && below_fill) ? staged[1][slot] : rotated[slot];
    end
    return word;
  endfunction

  function automatic row_t rotate(row_t source, logic [SLOT_WIDTH-1:0] amount);
    row_t result;
    for (int slot = 0; slot < ROW_DWORDS; slot++) begin
      result[slot] = source[SLOT_WIDTH'(slot)+amount];
    end
    return result;
  endfunction

  // Data and parity of a word, split for the write queue
  function automatic logic [1:0][ROW_WIDTH-1:0] data_of(row_t [1:0] rows);
    logic [1:0][ROW_WIDTH-1:0] data;
    for (int half = 0; half < 2; half++) begin
      for (int slot = 0; slot < ROW_DWORDS; slot++) begin
        data[half][slot*32+:32] = rows[half][slot].bits;
      end
    end
    return data;
  endfunction

  function automatic logic [1:0][ROW_PARITY_WIDTH-1:0] parity_of(row_t [1:0] rows);
    logic [1:0][ROW_PARITY_WIDTH-1:0] parity;
    for (int half = 0; half < 2; half++) begin
      for (int slot = 0; slot < ROW_DWORDS; slot++) begin
        parity[half][slot*DWORD_PARITY_WIDTH+:DWORD_PARITY_WIDTH] = rows[half][slot].parity;
      end
    end
    return parity;
  endfunction

  function automatic length_t message_length(logic [ROW_POINTER_WIDTH-1:0] row,
                                             logic [ROW_POINTER_WIDTH-1:0] start_row,
                                             logic [SLOT_WIDTH-1:0] fill);
    logic [LENGTH_WIDTH-SLOT_WIDTH-1:0] rows;
    rows = (LENGTH_WIDTH - SLOT_WIDTH)'(row - start_row);
    return {rows, fill};
  endfunction

  // Rows of the current word written since its last push: the current row once it holds a
  // dword, and in an upper row also the lower row if the message began below it
  function automatic dirty_t dirty_rows(logic [ROW_POINTER_WIDTH-1:0] row,
                                        logic [ROW_POINTER_WIDTH-1:0] start_row,
                                        logic [SLOT_WIDTH-1:0] fill);
    dirty_t dirty;
    dirty = '0;
    if (row[0]) begin
      dirty[1] = fill != '0;
      dirty[0] = row != start_row;
    end else begin
      dirty[0] = fill != '0;
    end
    return dirty;
  endfunction

  always_comb begin
    for (int slot = 0; slot < ROW_DWORDS; slot++) begin
      window[slot].bits   = in_window[slot*32+:32];
      window[slot].parity = in_window_parity[slot*DWORD_PARITY_WIDTH+:DWORD_PARITY_WIDTH];
    end
  end
  assign state_a = state[in_piece_a.msg_class];
  assign state_b = state[in_piece_b.msg_class];
  assign effect_a = evaluate(
      in_piece_a.length, in_piece_a.close, state_a, credit_rows[in_piece_a.msg_class] == '0
  );
  assign effect_b = evaluate(
      in_piece_b.length, in_piece_b.close, state_b, credit_rows[in_piece_b.msg_class] == '0
  );

  // Piece B of piece A's class
  logic                                 same_class;
  logic         [ROW_POINTER_WIDTH-1:0] follow_row;
  class_state_t                         follow_next;
  logic                                 follow_no_credit;
  logic         [       SLOT_WIDTH-1:0] fill_b;
  logic                                 length_error_b;
  logic                                 credit_error_b;

  // The walker sends a pause and the rest of its message as one piece, so here A has ended or
  // aborted its message and B opens the next one from the first dword of the row that A leaves
  // next. We take such a B together with A only when it runs on past the window. It then pushes
  // no word, and its new state is that row with B's length as the fill. A B that closes in the
  // window, which only a short message or a pause can bring, waits for the next cycle.
  assign same_class = in_piece_a.valid && in_piece_b.valid &&
      in_piece_a.msg_class == in_piece_b.msg_class;
  assign follow_row = effect_a.next.row;
  assign follow_no_credit =
      credit_rows[in_piece_b.msg_class] == ROW_COUNT_WIDTH'(effect_a.opens_row);

  always_comb begin
    follow_next.open = 1'b1;
    follow_next.length = LENGTH_WIDTH'(in_piece_b.length);
    follow_next.start_row = follow_row;
    follow_next.row = follow_row;
    follow_next.fill = SLOT_WIDTH'(in_piece_b.length);
    follow_next.dirty = follow_row[0] ? UPPER_ROW : LOWER_ROW;
  end

  assign fill_b = same_class ? '0 : state_b.fill;
  assign length_error_b = !same_class && effect_b.length_error;
  assign credit_error_b = same_class ? follow_no_credit : effect_b.credit_error;

  // Window dword first_slot lands on the fill position of the class
  assign rotated_a = rotate(window, in_piece_a.first_slot - state_a.fill);
  assign rotated_b = rotate(window, in_piece_b.first_slot - fill_b);

  // Which pieces go ahead this cycle
  assign stall = in_valid && !stopped && !queue_has_room;
  assign try_a = in_valid && !stopped && !stall && in_piece_a.valid;
  assign bad_a = effect_a.length_error || effect_a.credit_error;
  assign pushes_a = 2'(effect_a.push_first) + 2'(effect_a.push_second);
  assign pushes_b = same_class ? 2'd0 : 2'(effect_b.push_first) + 2'(effect_b.push_second);
  assign defer_b = try_a && !bad_a && in_piece_b.valid &&
      (same_class ? in_piece_b.close != CLOSE_NONE : 3'(pushes_a) + 3'(pushes_b) > 3'd2);
  assign try_b = in_valid && !stopped && !stall && in_piece_b.valid && !(try_a && bad_a) &&
      !defer_b;
  assign bad_b = length_error_b || credit_error_b;
  assign apply_a = try_a && !bad_a;
  assign apply_b = try_b && !bad_b;
  assign token_error = in_valid && !stopped && (in_malformed || in_no_message);

  assign accept_all = in_valid && !stall && !defer_b;
  assign accept_a_only = in_valid && !stall && defer_b;

  always_comb begin
    error = '0;
    error.bad_length = (try_a && effect_a.length_error) || (try_b && length_error_b);
    error.row_beyond_credit = (try_a && effect_a.credit_error) || (try_b && credit_error_b);
    error.malformed_directory = token_error && in_malformed;
    error.continuation_without_message = token_error && in_no_message;
  end

  // Staging rows per class
  // When both pieces take a class, only B is staged. A's message has ended or aborted, so its
  // rows are either in its own word writes or given up.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      takes_a[c] = apply_a && in_piece_a.msg_class == CLASS_WIDTH'(c);
      takes_b[c] = apply_b && in_piece_b.msg_class == CLASS_WIDTH'(c);
      writes_a[c] =
          row_writes(state[c].row[0], state[c].fill, spills_of(state[c].fill, in_piece_a.length));
      if (same_class) begin
        writes_b[c] = row_writes(follow_row[0], '0, 1'b0);
      end else begin
        writes_b[c] =
            row_writes(state[c].row[0], state[c].fill, spills_of(state[c].fill, in_piece_b.length));
      end
      if (takes_b[c]) begin
        piece_rows[c] = rotated_b;
        staging_write[c] = writes_b[c];
      end else begin
        piece_rows[c] = rotated_a;
        staging_write[c] = takes_a[c] ? writes_a[c] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int half = 0; half < 2; half++) begin
        for (int slot = 0; slot < ROW_DWORDS; slot++) begin
          if (staging_write[c][half][slot]) begin
            staging[c][half][slot] <= piece_rows[c][slot];
          end
        end
      end
    end
  end

  // Class state
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      next_state[c] = state[c];
      if (takes_b[c]) begin
        next_state[c] = same_class ? follow_next : effect_b.next;
      end else if (takes_a[c]) begin
        next_state[c] = effect_a.next;
      end
      if (drop_open && next_state[c].open) begin
        next_state[c].open = 1'b0;
        next_state[c].length = '0;
        next_state[c].row = next_state[c].start_row;
        next_state[c].fill = '0;
        next_state[c].dirty = '0;
      end

      // A message that ended in a flit whose verdict never passed was not committed, so its
      // rows are reused from the committed end on. Nothing is in flight at the restart.
      if (session_restart) begin
        next_state[c].start_row = committed_end[c];
        next_state[c].row = committed_end[c];
      end
    end
  end

  // Row position
  // The open flag and the row counters decide where a class's rows start and end, and so the
  // credit returned for them. They sit in vote registers so that an upset cannot move them for
  // the rest of the session.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      position_next[c].open = next_state[c].open;
      position_next[c].start_row = next_state[c].start_row;
      position_next[c].row = next_state[c].row;
      position_next[c].fill = next_state[c].fill;
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_position
    um_vote_reg #(
        .WIDTH($bits(position_t))
    ) u_position (
        .clk,
        .rst_n,
        .load(1'b1),
        .d   (position_next[c]),
        .q   (position_q[c])
    );
  end

  // Message length and dirty rows
  // A message fills its rows from the first dword of start_row on, so both follow from the
  // voted position. We derive them rather than keep a copy that an upset could change.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      state[c].open = position_q[c].open;
      state[c].length = '0;
      state[c].start_row = position_q[c].start_row;
      state[c].row = position_q[c].row;
      state[c].fill = position_q[c].fill;
      state[c].dirty = '0;
      if (position_q[c].open) begin
        state[c].length =
            message_length(position_q[c].row, position_q[c].start_row, position_q[c].fill);
        state[c].dirty = dirty_rows(position_q[c].row, position_q[c].start_row, position_q[c].fill);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      rows_opened[c] = 2'(takes_a[c] && effect_a.opens_row) +
          2'(takes_b[c] && (same_class || effect_b.opens_row));
      received_end[c] = state[c].row + ROW_POINTER_WIDTH'(state[c].fill != '0);
    end
  end

  // Word writes, in piece order. Each gets its field parity as it is pushed.
  always_comb begin
    first_a.msg_class = in_piece_a.msg_class;
    first_a.word = state_a.row[ROW_POINTER_WIDTH-2:1];
    first_a.mask = effect_a.first_mask;
    first_a.meta = effect_a.first_meta;
    first_a.commit = effect_a.first_commit;
    first_a.commit_pointer = effect_a.commit_pointer;
    first_a.flit_tag = in_flit_tag;
    word_a = first_word(staging[in_piece_a.msg_class], rotated_a, state_a.row[0], state_a.fill);
    first_a.data = data_of(word_a);
    first_a.data_parity = parity_of(word_a);
    first_a.field_parity = 1'b0;

    first_b.msg_class = in_piece_b.msg_class;
    first_b.word = state_b.row[ROW_POINTER_WIDTH-2:1];
    first_b.mask = effect_b.first_mask;
    first_b.meta = effect_b.first_meta;
    first_b.commit = effect_b.first_commit;
    first_b.commit_pointer = effect_b.commit_pointer;
    first_b.flit_tag = in_flit_tag;
    word_b = first_word(staging[in_piece_b.msg_class], rotated_b, state_b.row[0], state_b.fill);
    first_b.data = data_of(word_b);
    first_b.data_parity = parity_of(word_b);
    first_b.field_parity = 1'b0;

    // A second write holds only the last row, the lower row of the next word
    second_a = first_a;
    second_a.word = first_a.word + CLASS_WORD_WIDTH'(1);
    second_a.mask = LOWER_ROW;
    second_a.meta[1] = '0;
    second_a.meta[0].last = 1'b1;
    second_a.meta[0].dwords = effect_a.last_dwords;
    second_a.commit = effect_a.second_commit;
    second_a.data = data_of({rotated_a, rotated_a});
    second_a.data_parity = parity_of({rotated_a, rotated_a});

    second_b = first_b;
    second_b.word = first_b.word + CLASS_WORD_WIDTH'(1);
    second_b.mask = LOWER_ROW;
    second_b.meta[1] = '0;
    second_b.meta[0].last = 1'b1;
    second_b.meta[0].dwords = effect_b.last_dwords;
    second_b.commit = effect_b.second_commit;
    second_b.data = data_of({rotated_b, rotated_b});
    second_b.data_parity = parity_of({rotated_b, rotated_b});
  end

  assign push_first_a  = apply_a && effect_a.push_first;
  assign push_second_a = apply_a && effect_a.push_second;
  assign push_first_b  = apply_b && !same_class && effect_b.push_first;
  assign push_second_b = apply_b && !same_class && effect_b.push_second;

  always_comb begin
    push_valid[0] = push_first_a || push_first_b;
    push_valid[1] = push_first_a ? (push_second_a || push_first_b) : push_second_b;
    push_entry[0] = push_first_a ? sealed(first_a) : sealed(first_b);
    if (push_first_a) begin
      push_entry[1] = push_second_a ? sealed(second_a) : sealed(first_b);
    end else begin
      push_entry[1] = sealed(second_b);
    end
  end

endmodule
