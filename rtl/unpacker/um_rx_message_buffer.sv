// Receive message buffer of the unpacker.
// Word writes from the router pass through a short queue into a two-port RAM of 256 words of
// two rows each (64 words per class), with SECDED check bits per 64-bit group and each row's
// last and dword-count bits under a shortened code in a slice of their own. A write that
// carries a commit moves its class's committed end once the word is in the RAM and its flit's
// release check has passed, and until then the commit waits with its flit's tag. The read side
// fetches up to two committed rows per cycle, registers the RAM words as read and files them two
// cycles later, decoded and with new check bits, into a four-row output FIFO per class. A row
// with an uncorrectable group lands poisoned, is never offered, and is reported as uncorrectable
// for as long as it sits at the head. The data carries parity from the unpacker's input to the
// RAM write, where a word that fails it is not written and no later commit is taken.
module um_rx_message_buffer
  import um_pkg::*;
  import um_unpack_pkg::*;
  import um_secded_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    // Word writes
    input  logic        [               1:0]                        push_valid,
    input  word_write_t [               1:0]                        push_entry,
    output logic                                                    queue_has_room,
    output logic                                                    writes_drained,
    // Release check
    input  logic                                                    verdict_pass,
    input  logic                                                    verdict_fail,
    input  logic        [FLIT_TAG_WIDTH-1:0]                        judge_tag,
    input  logic                                                    check_failed,
    input  logic                                                    session_restart,
    output logic        [   NUM_CLASSES-1:0][ROW_POINTER_WIDTH-1:0] committed_end,
    // Rows freed by reading
    output logic        [   NUM_CLASSES-1:0][ROW_POINTER_WIDTH-1:0] read_pointer,
    // Outputs
    output logic        [   NUM_CLASSES-1:0]                        out_valid,
    input  logic        [   NUM_CLASSES-1:0]                        out_ready,
    output egress_row_t [   NUM_CLASSES-1:0]                        out_row,
    output logic                                                    uncorrectable,
    output logic                                                    parity_fault
);

  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned EGRESS_DEPTH = 4;
  localparam int unsigned EGRESS_COUNT_WIDTH = $clog2(EGRESS_DEPTH + 1);
  localparam int unsigned EGRESS_INDEX_WIDTH = $clog2(EGRESS_DEPTH);
  localparam int unsigned GROUPS_PER_ROW = ROW_WIDTH / SECDED_DATA_WIDTH;
  localparam int unsigned META_BITS = $bits(row_meta_t);
  // Each row's metadata and its check bits take 12 bits of one 32-bit macro slice
  localparam int unsigned META_ROW_WIDTH = META_BITS + SECDED_CHECK_WIDTH;
  localparam int unsigned META_SLICE_WIDTH = 32;
  localparam int unsigned META_USED_WIDTH = ROWS_PER_WORD * META_ROW_WIDTH;

  // Write queue
  word_write_t                                                    write_head;
  logic                                                           write_valid;
  logic        [   QUEUE_COUNT_WIDTH-1:0]                         queue_count;
  logic        [BUFFER_ADDRESS_WIDTH-1:0]                         write_address;
  logic        [          WORD_WIDTH-1:0]                         write_data;
  logic        [          WORD_WIDTH-1:0]                         write_mask;
  logic        [    META_SLICE_WIDTH-1:0]                         meta_write_data;
  logic        [    META_SLICE_WIDTH-1:0]                         meta_write_mask;
  logic        [       ROWS_PER_WORD-1:0][SECDED_CHECK_WIDTH-1:0] meta_write_check;
  logic                                                           write_fault;
  logic                                                           write_fault_seen;
  logic                                                           write_good;
  logic                                                           commit_write;

  logic        [         NUM_CLASSES-1:0][ ROW_POINTER_WIDTH-1:0] committed_end_next;
  logic        [      FLIT_TAG_WIDTH-1:0]                         write_flits_ahead;

  // Commit waiting for the verdict of the flit being judged
  typedef struct packed {
    logic                         valid;
    logic [ROW_POINTER_WIDTH-1:0] pointer;
  } pending_t;

  pending_t [                 NUM_CLASSES-1:0]                        pending;
  pending_t [                 NUM_CLASSES-1:0]                        pending_next;
  logic     [                 NUM_CLASSES-1:0][ROW_POINTER_WIDTH-1:0] read_pointer_next;

  // Read request
  logic     [                 NUM_CLASSES-1:0]                        request;
  logic     [                 NUM_CLASSES-1:0]                        two_rows;
  logic     [                 NUM_CLASSES-1:0]                        grant;
  logic     [                 CLASS_WIDTH-1:0]                        grant_class;
  logic     [                 CLASS_WIDTH-1:0]                        last_grant;
  logic                                                               read_enable;
  logic     [        BUFFER_ADDRESS_WIDTH-1:0]                        read_address;
  logic     [                  WORD_WIDTH-1:0]                        read_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // A corrected group is used as it is, and the spare bits of the metadata slice stay unused
  logic     [GROUPS_PER_ROW*ROWS_PER_WORD-1:0]                        read_corrected;
  logic     [            META_SLICE_WIDTH-1:0]                        meta_read_data;
  logic     [               ROWS_PER_WORD-1:0]                        meta_single;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [GROUPS_PER_ROW*ROWS_PER_WORD-1:0]                        read_uncorrectable;
  logic     [             META_USED_WIDTH-1:0]                        meta_stage;
  logic     [               ROWS_PER_WORD-1:0][SECDED_DATA_WIDTH-1:0] meta_decoded;
  logic     [               ROWS_PER_WORD-1:0]                        meta_double;
  logic     [               ROWS_PER_WORD-1:0]                        decoded_poison;

  // Read in flight
  typedef struct packed {
    logic                          valid;
    logic [CLASS_WIDTH-1:0]        msg_class;
    logic                          two;
    logic [EGRESS_INDEX_WIDTH-1:0] slot;
  } fetch_t;

  fetch_t                                                                         fetch;
  fetch_t                                                                         fetch_next;
  logic                                                                           fetch_valid;
  logic       [  CLASS_WIDTH-1:0]                                                 fetch_class;
  logic                                                                           fetch_two;
  fetch_t                                                                         landing;
  logic       [ROWS_PER_WORD-1:0]                                                 landing_taken;
  logic       [ROWS_PER_WORD-1:0]                                                 landing_poison;

  // Output FIFOs
  coded_row_t [ROWS_PER_WORD-1:0]                                                 landed_rows;
  logic       [ROWS_PER_WORD-1:0][        ROW_GROUPS-1:0][SECDED_CHECK_WIDTH-1:0] landed_check;
  logic       [  NUM_CLASSES-1:0][EGRESS_COUNT_WIDTH-1:0]                         egress_count;
  logic       [  NUM_CLASSES-1:0]                                                 head_fault;
  /* verilator lint_off UNUSEDSIGNAL */
  // Rows pushed and classes stopped are read by the bound checker only
  logic       [  NUM_CLASSES-1:0][                   1:0]                         egress_push;
  logic       [  NUM_CLASSES-1:0]                                                 head_poisoned;
  /* verilator lint_on UNUSEDSIGNAL */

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
  assign writes_drained = queue_count == '0;

  // Write check
  // A word whose data or fields fail their parity may have a wrong address, mask, end or commit,
  // so it is not written and its commit is dropped. Every later commit is dropped as well until
  // the session restarts, because the message that lost the word may end in a later write. The
  // restart then takes each class back to its committed end.
  assign write_fault = write_valid && word_write_fault(write_head);
  assign write_good = write_valid && !write_fault;
  assign commit_write = write_good && write_head.commit && !write_fault_seen;

  um_vote_reg #(
      .WIDTH(1)
  ) u_write_fault (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (!session_restart && (write_fault_seen || write_fault)),
      .q   (write_fault_seen)
  );

  // Row data
  // A row is four whole groups, so the per-row mask never splits a group.
  assign write_address = {write_head.msg_class, write_head.word};
  assign write_data = write_head.data;
  assign write_mask = {{ROW_WIDTH{write_head.mask[1]}}, {ROW_WIDTH{write_head.mask[0]}}};

  um_ram_2p_ecc #(
      .WORDS(BUFFER_WORDS),
      .WIDTH(WORD_WIDTH),
      .READ_STAGE(1)
  ) u_ram (
      .clk,
      .write_enable(write_good),
      .write_address,
      .write_data,
      .write_mask,
      .read_enable,
      .read_address,
      .read_data,
      .read_corrected,
      .read_uncorrectable
  );

  // Row metadata
  // The metadata of one row is written without the other's, so it cannot share a group. Each
  // row gets the 8 check bits of its 4 bits with the other 60 data bits taken as zero.
  for (genvar half = 0; half < ROWS_PER_WORD; half++) begin : g_meta_encode
    um_secded_encode u_encode (
        .data (SECDED_DATA_WIDTH'(write_head.meta[half])),
        .check(meta_write_check[half])
    );
  end

  assign meta_write_data = {
    (META_SLICE_WIDTH - META_USED_WIDTH)'(0),
    meta_write_check[1],
    write_head.meta[1],
    meta_write_check[0],
    write_head.meta[0]
  };
  assign meta_write_mask = {
    (META_SLICE_WIDTH - META_USED_WIDTH)'(0),
    {META_ROW_WIDTH{write_head.mask[1]}},
    {META_ROW_WIDTH{write_head.mask[0]}}
  };

  um_ram_2p #(
      .WORDS(BUFFER_WORDS),
      .WIDTH(META_SLICE_WIDTH)
  ) u_meta_ram (
      .clk,
      .write_enable(write_good),
      .write_address,
      .write_data(meta_write_data),
      .write_mask(meta_write_mask),
      .read_enable,
      .read_address,
      .read_data(meta_read_data)
  );

  // Read stage
  // The slice's words are registered as read, like the data RAM's inside its wrapper, so that
  // no path runs from a macro's output through a decode. Both stages load in every cycle
  // without a reset, because the RAM's read data holds between reads, and their flops are
  // covered by the check bits they hold.
  always_ff @(posedge clk) begin
    meta_stage <= meta_read_data[META_USED_WIDTH-1:0];
  end

  for (genvar half = 0; half < ROWS_PER_WORD; half++) begin : g_meta_decode
    um_secded_decode u_decode (
        .data(SECDED_DATA_WIDTH'(meta_stage[half*META_ROW_WIDTH+:META_BITS])),
        .check(meta_stage[half*META_ROW_WIDTH+META_BITS+:SECDED_CHECK_WIDTH]),
        .corrected_data(meta_decoded[half]),
        .single_error(meta_single[half]),
        .double_error(meta_double[half])
    );
  end

  // Commits
  // Committed rows become readable once their last word is written and its flit has passed the
  // release check. A beat takes three cycles from the release port to the RAM write, and the
  // verdict comes two cycles after beat 7 is taken, so only the flit being judged can have a
  // commit waiting and the words of the flit before it are written before the verdict. A word
  // of any other tag can only follow a failed verdict, and its commit is dropped.
  assign write_flits_ahead = write_head.flit_tag - judge_tag;

  always_comb begin
    committed_end_next = committed_end;
    pending_next = pending;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (verdict_pass && pending[c].valid) begin
        committed_end_next[c] = pending[c].pointer;
      end
      if (verdict_pass || verdict_fail || session_restart) begin
        pending_next[c] = '0;
      end

      if (commit_write && write_head.msg_class == CLASS_WIDTH'(c)) begin
        if (write_flits_ahead == '1 || (write_flits_ahead == '0 && verdict_pass)) begin
          committed_end_next[c] = write_head.commit_pointer;
        end else if (write_flits_ahead == '0 && !verdict_fail && !check_failed) begin
          pending_next[c] = '{valid: 1'b1, pointer: write_head.commit_pointer};
        end
      end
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
          (EGRESS_COUNT_WIDTH + 1)'(fetch_two ? 2 : 1) : '0) +
          ((landing.valid && landing.msg_class == CLASS_WIDTH'(c)) ?
          (EGRESS_COUNT_WIDTH + 1)'(landing.two ? 2 : 1) : '0);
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

  // Reads in flight
  // A read's words reach the read stage one cycle after the fetch and land in the output FIFO,
  // decoded, a cycle later. An upset here would push a row twice, drop it or file it under
  // another class, so both steps sit in vote registers, which are loaded in every cycle.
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

  um_vote_reg #(
      .WIDTH($bits(fetch_t))
  ) u_landing (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (fetch),
      .q   (landing)
  );

  // Row pointers
  // The committed end and the read pointer decide which rows are held, and so the credit
  // returned for them, and a waiting commit decides which rows become readable. They sit in
  // vote registers so that an upset cannot move them for the rest of the session.
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_pointer
    um_vote_reg #(
        .WIDTH($bits(pending_t))
    ) u_pending (
        .clk,
        .rst_n,
        .load(1'b1),
        .d   (pending_next[c]),
        .q   (pending[c])
    );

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

  // Landed rows
  // The check bits are formed again from the decoded rows, so no flop after the decode goes
  // without them. A poisoned row gets the poison pattern on the check bits of all four groups.
  // A correction into one of the metadata bits taken as zero can only come from several upsets,
  // so it poisons the row.
  for (genvar half = 0; half < ROWS_PER_WORD; half++) begin : g_land
    for (genvar group = 0; group < ROW_GROUPS; group++) begin : g_encode
      um_secded_encode u_encode (
          .data (read_data[half*ROW_WIDTH+group*SECDED_DATA_WIDTH+:SECDED_DATA_WIDTH]),
          .check(landed_check[half][group])
      );
    end
  end

  always_comb begin
    for (int half = 0; half < ROWS_PER_WORD; half++) begin
      decoded_poison[half] = |read_uncorrectable[half*GROUPS_PER_ROW+:GROUPS_PER_ROW] ||
          meta_double[half] || |meta_decoded[half][SECDED_DATA_WIDTH-1:META_BITS];
      landed_rows[half].data = read_data[half*ROW_WIDTH+:ROW_WIDTH];
      landed_rows[half].data_check = landed_check[half] ^
          {ROW_GROUPS{decoded_poison[half] ? POISON_CHECK : SECDED_CHECK_WIDTH'(0)}};
      landed_rows[half].meta = meta_decoded[half][META_BITS-1:0];
      landed_rows[half].meta_check = meta_check_bits(meta_decoded[half][META_BITS-1:0]);
      landing_taken[half] = landing.valid && (landing.two || landing.slot[0] == 1'(half));
      landing_poison[half] = landing_taken[half] && decoded_poison[half];
    end
  end

  // Output FIFOs
  // Row r of a class always sits in slot r mod 4, because the read pointer counts every row
  // pushed since reset, so each slot takes its data from one half of the RAM word only.
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_egress
    logic land_valid;

    assign land_valid = landing.valid && landing.msg_class == CLASS_WIDTH'(c);
    assign egress_push[c] = {land_valid && landing.two, land_valid};

    um_output_fifo u_fifo (
        .clk,
        .rst_n,
        .land_valid,
        .land_two(landing.two),
        .land_slot(landing.slot),
        .landed_rows,
        .landed_poison(decoded_poison),
        .out_valid(out_valid[c]),
        .out_ready(out_ready[c]),
        .out_row(out_row[c]),
        .rows_held(egress_count[c]),
        .head_fault(head_fault[c]),
        .stopped(head_poisoned[c])
    );
  end

  // Outputs
  // A row that cannot be corrected at the head of its FIFO is reported for as long as it is
  // there, which is until rst_n, because the class stops in front of it.
  assign uncorrectable = |landing_poison || |head_fault;
  assign parity_fault  = write_fault;

endmodule
