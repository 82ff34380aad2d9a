// Receive message buffer of the unpacker.
// Word writes from the router pass through a short queue into a two-port RAM of 256 words of
// two rows each (64 words per class), with the rows' last and dword-count bits in a slice above
// the data. A write that carries a commit moves its class's committed end once the word is in
// the RAM. The read side fetches up to two committed rows per cycle into a four-row FIFO per
// class, which feeds that class's output.
module um_rx_message_buffer
  import um_pkg::*;
  import um_unpack_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // Word writes
    input  logic        [            1:0]                        push_valid,
    input  word_write_t [            1:0]                        push_entry,
    output logic                                                 queue_has_room,
    // Rows freed by reading
    output logic        [NUM_CLASSES-1:0][ROW_POINTER_WIDTH-1:0] read_pointer,
    // Outputs
    output logic        [NUM_CLASSES-1:0]                        out_valid,
    input  logic        [NUM_CLASSES-1:0]                        out_ready,
    output egress_row_t [NUM_CLASSES-1:0]                        out_row
);

  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned EGRESS_DEPTH = 4;
  localparam int unsigned EGRESS_COUNT_WIDTH = $clog2(EGRESS_DEPTH + 1);
  localparam int unsigned EGRESS_INDEX_WIDTH = $clog2(EGRESS_DEPTH);
  localparam int unsigned META_WIDTH = ROWS_PER_WORD * $bits(row_meta_t);
  // The row metadata takes one more 32-bit macro slice, most of which stays unused
  localparam int unsigned META_SLICE_WIDTH = 32;
  localparam int unsigned RAM_WIDTH = WORD_WIDTH + META_SLICE_WIDTH;

  // Write queue
  word_write_t                                                   write_head;
  logic                                                          write_valid;
  logic        [   QUEUE_COUNT_WIDTH-1:0]                        queue_count;
  logic        [BUFFER_ADDRESS_WIDTH-1:0]                        write_address;
  logic        [           RAM_WIDTH-1:0]                        write_data;
  logic        [           RAM_WIDTH-1:0]                        write_mask;

  logic        [         NUM_CLASSES-1:0][ROW_POINTER_WIDTH-1:0] committed_end;
  logic        [         NUM_CLASSES-1:0][ROW_POINTER_WIDTH-1:0] committed_end_next;
  logic        [         NUM_CLASSES-1:0][ROW_POINTER_WIDTH-1:0] read_pointer_next;

  // Read request
  logic        [         NUM_CLASSES-1:0]                        request;
  logic        [         NUM_CLASSES-1:0]                        two_rows;
  logic        [         NUM_CLASSES-1:0]                        grant;
  logic        [         CLASS_WIDTH-1:0]                        grant_class;
  logic        [         CLASS_WIDTH-1:0]                        last_grant;
  logic                                                          read_enable;
  logic        [BUFFER_ADDRESS_WIDTH-1:0]                        read_address;
  /* verilator lint_off UNUSEDSIGNAL */
  // Spare bits of the metadata slice
  logic        [           RAM_WIDTH-1:0]                        read_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read in flight
  typedef struct packed {
    logic                          valid;
    logic [CLASS_WIDTH-1:0]        msg_class;
    logic                          two;
    logic [EGRESS_INDEX_WIDTH-1:0] slot;
  } fetch_t;

  fetch_t                             fetch;
  fetch_t                             fetch_next;
  logic                               fetch_valid;
  logic      [       CLASS_WIDTH-1:0] fetch_class;
  logic                               fetch_two;
  logic      [EGRESS_INDEX_WIDTH-1:0] fetch_slot;
  row_meta_t [     ROWS_PER_WORD-1:0] fetch_meta;

  // Output FIFOs
  typedef struct packed {
    logic [EGRESS_INDEX_WIDTH-1:0] head;
    logic [EGRESS_COUNT_WIDTH-1:0] count;
  } egress_pointer_t;

  egress_pointer_t [  NUM_CLASSES-1:0]                         egress_pointer;
  egress_pointer_t [  NUM_CLASSES-1:0]                         egress_next;
  egress_row_t     [ROWS_PER_WORD-1:0]                         fetch_rows;
  egress_row_t     [  NUM_CLASSES-1:0][      EGRESS_DEPTH-1:0] egress_store;
  logic            [  NUM_CLASSES-1:0][EGRESS_INDEX_WIDTH-1:0] egress_head;
  logic            [  NUM_CLASSES-1:0][EGRESS_COUNT_WIDTH-1:0] egress_count;
  logic            [  NUM_CLASSES-1:0][                   1:0] egress_push;
  logic            [  NUM_CLASSES-1:0][      EGRESS_DEPTH-1:0] egress_write;

  um_unpack_fifo #(
      .WIDTH($bits(word_write_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_write_queue (
      .clk,
      .rst_n,
      .push_valid,
      .push_data(push_entry),
      .pop(write_valid),
      .head(write_head),
      .not_empty(write_valid),
      .count(queue_count)
  );

  // Room for the two writes a cycle can bring. The head goes to the RAM in every cycle that the
  // queue holds a word, so a queue that is not full can take two more.
  assign queue_has_room = queue_count < QUEUE_COUNT_WIDTH'(QUEUE_DEPTH);

  // RAM word: rows, then each row's metadata
  assign write_address = {write_head.msg_class, write_head.word};
  assign write_data = {(META_SLICE_WIDTH - META_WIDTH)'(0), write_head.meta, write_head.data};
  assign write_mask = {
    (META_SLICE_WIDTH - META_WIDTH)'(0),
    {$bits(row_meta_t) {write_head.mask[1]}},
    {$bits(row_meta_t) {write_head.mask[0]}},
    {ROW_WIDTH{write_head.mask[1]}},
    {ROW_WIDTH{write_head.mask[0]}}
  };

  um_ram_2p #(
      .WORDS(BUFFER_WORDS),
      .WIDTH(RAM_WIDTH)
  ) u_ram (
      .clk,
      .write_enable(write_valid),
      .write_address,
      .write_data,
      .write_mask,
      .read_enable,
      .read_address,
      .read_data
  );

  // Committed rows become readable once their last word is written
  always_comb begin
    committed_end_next = committed_end;
    if (write_valid && write_head.commit) begin
      committed_end_next[write_head.msg_class] = write_head.commit_pointer;
    end
  end

  // Read requests: whole words where possible, never the word being written
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [ROW_POINTER_WIDTH-1:0] available;
      logic [EGRESS_COUNT_WIDTH:0]    reserved;
      logic [BUFFER_ADDRESS_WIDTH-1:0] address;
      available = committed_end[c] - read_pointer[c];
      two_rows[c] = !read_pointer[c][0] && available >= ROW_POINTER_WIDTH'(2);
      reserved = (EGRESS_COUNT_WIDTH + 1)'(egress_count[c]) +
          ((fetch_valid && fetch_class == CLASS_WIDTH'(c)) ?
          (EGRESS_COUNT_WIDTH + 1)'(fetch_two ? 2 : 1) : '0);
      address = {CLASS_WIDTH'(c), read_pointer[c][ROW_POINTER_WIDTH-2:1]};
      request[c] = available != '0 &&
          reserved + (EGRESS_COUNT_WIDTH + 1)'(two_rows[c] ? 2 : 1) <=
          (EGRESS_COUNT_WIDTH + 1)'(EGRESS_DEPTH) &&
          !(write_valid && write_address == address);
    end
  end

  // Round robin, starting after the last class served
  always_comb begin
    grant = '0;
    grant_class = '0;
    for (int step = NUM_CLASSES; step >= 1; step--) begin
      logic [CLASS_WIDTH-1:0] candidate;
      candidate = last_grant + CLASS_WIDTH'(step);
      if (request[candidate]) begin
        grant = '0;
        grant[candidate] = 1'b1;
        grant_class = candidate;
      end
    end
  end

  assign read_enable  = |grant;
  assign read_address = {grant_class, read_pointer[grant_class][ROW_POINTER_WIDTH-2:1]};

  always_comb begin
    read_pointer_next = read_pointer;
    if (read_enable) begin
      read_pointer_next[grant_class] = read_pointer[grant_class] +
          ROW_POINTER_WIDTH'(two_rows[grant_class] ? 2 : 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_grant <= '0;
    end else if (read_enable) begin
      last_grant <= grant_class;
    end
  end

  // Read in flight
  // An upset here would push a row twice, drop it or file it under another class, so the
  // fetch sits in a vote register, which is loaded in every cycle.
  always_comb begin
    fetch_next.valid = read_enable;
    fetch_next.msg_class = fetch.msg_class;
    fetch_next.two = fetch.two;
    fetch_next.slot = fetch.slot;
    if (read_enable) begin
      fetch_next.msg_class = grant_class;
      fetch_next.two = two_rows[grant_class];
      fetch_next.slot = read_pointer[grant_class][EGRESS_INDEX_WIDTH-1:0];
    end
  end

  um_vote_reg #(
      .WIDTH($bits(fetch_t))
  ) u_fetch (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (fetch_next),
      .q   (fetch)
  );

  assign fetch_valid = fetch.valid;
  assign fetch_class = fetch.msg_class;
  assign fetch_two   = fetch.two;
  assign fetch_slot  = fetch.slot;

  // Row pointers
  // The committed end and the read pointer decide which rows are held, and so the credit
  // returned for them. They sit in vote registers so that an upset cannot move them for the
  // rest of the session.
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_pointer
    um_vote_reg #(
        .WIDTH(ROW_POINTER_WIDTH)
    ) u_committed_end (
        .clk,
        .rst_n,
        .load(1'b1),
        .d   (committed_end_next[c]),
        .q   (committed_end[c])
    );

    um_vote_reg #(
        .WIDTH(ROW_POINTER_WIDTH)
    ) u_read_pointer (
        .clk,
        .rst_n,
        .load(1'b1),
        .d   (read_pointer_next[c]),
        .q   (read_pointer[c])
    );
  end

  assign fetch_meta = read_data[WORD_WIDTH+:META_WIDTH];

  // Output FIFOs
  // Row r of a class always sits in slot r mod 4, because the read pointer counts every row
  // pushed since reset. Each slot then takes its data from one half of the RAM word only.
  always_comb begin
    for (int half = 0; half < ROWS_PER_WORD; half++) begin
      fetch_rows[half].meta = fetch_meta[half];
      fetch_rows[half].data = read_data[half*ROW_WIDTH+:ROW_WIDTH];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      egress_push[c]  = '0;
      egress_write[c] = '0;
      if (fetch_valid && fetch_class == CLASS_WIDTH'(c)) begin
        egress_push[c] = {fetch_two, 1'b1};
        egress_write[c][fetch_slot] = 1'b1;
        if (fetch_two) begin
          egress_write[c][fetch_slot+EGRESS_INDEX_WIDTH'(1)] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int slot = 0; slot < EGRESS_DEPTH; slot++) begin
        if (egress_write[c][slot]) begin
          egress_store[c][slot] <= fetch_rows[slot%ROWS_PER_WORD];
        end
      end
    end
  end

  // Output FIFO head and count
  // An upset of either would misorder or drop the rows of the class until rst_n, so both sit in
  // a vote register per class.
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_egress
    logic pop;

    assign pop = out_valid[c] && out_ready[c];
    assign egress_next[c].head = egress_head[c] + EGRESS_INDEX_WIDTH'(pop);
    assign egress_next[c].count = egress_count[c] + EGRESS_COUNT_WIDTH'(egress_push[c][0]) +
        EGRESS_COUNT_WIDTH'(egress_push[c][1]) - EGRESS_COUNT_WIDTH'(pop);

    um_vote_reg #(
        .WIDTH($bits(egress_pointer_t))
    ) u_egress (
        .clk,
        .rst_n,
        .load(1'b1),
        .d   (egress_next[c]),
        .q   (egress_pointer[c])
    );

    assign egress_head[c]  = egress_pointer[c].head;
    assign egress_count[c] = egress_pointer[c].count;
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      out_valid[c] = egress_count[c] != '0;
      out_row[c]   = egress_store[c][egress_head[c]];
    end
  end

endmodule
