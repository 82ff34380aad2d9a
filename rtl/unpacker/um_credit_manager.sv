// Credit manager.
// Receive side: per class we track the rows granted to the far transmitter and not yet
// received, and grant one more unit of 8 rows whenever the rows neither held nor granted reach
// 8, so the grant never exceeds the free space. A new session therefore starts with 16 units
// when the buffer is empty. Transmit side: the far end's cumulative counters are turned into
// rows the packer may still send. Every counter sits in a vote register, because credits are
// sent as steps and an upset counter would stay wrong for the rest of the session.
module um_credit_manager
  import um_pkg::*;
  import um_unpack_pkg::*;
(
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      session_end,
    input  logic                                                      session_restart,
    // Receive side
    input  logic             [NUM_CLASSES-1:0][                  1:0] rows_opened,
    input  logic             [NUM_CLASSES-1:0][ROW_POINTER_WIDTH-1:0] rows_held,
    output logic             [NUM_CLASSES-1:0][  ROW_COUNT_WIDTH-1:0] credit_rows,
    output credit_counters_t                                          grant_counter,
    // Transmit side
    input  logic                                                      link_control_valid,
    input  credit_counters_t                                          link_control_credit,
    input  logic             [NUM_CLASSES-1:0]                        row_consume,
    output logic             [NUM_CLASSES-1:0][  ROW_COUNT_WIDTH-1:0] rows_available,
    output logic                                                      credit_overflow
);

  localparam int unsigned UNIT_WIDTH = CREDIT_COUNTER_WIDTH;
  localparam int unsigned SUM_WIDTH = ROW_COUNT_WIDTH + 1;
  localparam int unsigned UNIT_SHIFT = $clog2(ROWS_PER_CREDIT);

  logic             [NUM_CLASSES-1:0][      SUM_WIDTH-1:0] ungranted;
  logic             [NUM_CLASSES-1:0][     UNIT_WIDTH-1:0] new_units;
  credit_counters_t                                        last_seen;
  logic             [NUM_CLASSES-1:0][     UNIT_WIDTH-1:0] step;
  logic             [NUM_CLASSES-1:0][      SUM_WIDTH-1:0] stepped;
  logic             [NUM_CLASSES-1:0]                      class_overflow;

  logic             [NUM_CLASSES-1:0][ROW_COUNT_WIDTH-1:0] credit_rows_next;
  credit_counters_t                                        grant_counter_next;
  logic             [NUM_CLASSES-1:0][ROW_COUNT_WIDTH-1:0] rows_available_next;
  credit_counters_t                                        last_seen_next;

  // Grants
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      ungranted[c] = SUM_WIDTH'(ROWS_PER_CLASS) - SUM_WIDTH'(credit_rows[c]) -
          SUM_WIDTH'(rows_held[c]);
      // A negative value would mean more rows out than the buffer has; grant nothing then
      new_units[c] = ungranted[c][SUM_WIDTH-1] ? '0 : UNIT_WIDTH'(ungranted[c] >> UNIT_SHIFT);
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (session_restart) begin
        credit_rows_next[c]   = '0;
        grant_counter_next[c] = '0;
      end else begin
        credit_rows_next[c] = credit_rows[c] - ROW_COUNT_WIDTH'(rows_opened[c]) +
            (ROW_COUNT_WIDTH'(new_units[c]) << UNIT_SHIFT);
        grant_counter_next[c] = grant_counter[c] + new_units[c];
      end
    end
  end

  // Transmit credit
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      step[c] = link_control_credit[c] - last_seen[c];
      stepped[c] = SUM_WIDTH'(rows_available[c]) - SUM_WIDTH'(row_consume[c]) +
          (SUM_WIDTH'(step[c]) << UNIT_SHIFT);
      class_overflow[c] = link_control_valid &&
          (step[c] > UNIT_WIDTH'(CREDITS_PER_CLASS) ||
           stepped[c] > SUM_WIDTH'(ROWS_PER_CLASS));
    end
  end

  assign credit_overflow = |class_overflow;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      rows_available_next[c] = rows_available[c];
      last_seen_next[c] = last_seen[c];
      if (session_end) begin
        rows_available_next[c] = '0;
        last_seen_next[c] = '0;
      end else if (link_control_valid && !class_overflow[c]) begin
        rows_available_next[c] = ROW_COUNT_WIDTH'(stepped[c]);
        last_seen_next[c] = link_control_credit[c];
      end else if (row_consume[c] && rows_available[c] != '0) begin
        rows_available_next[c] = rows_available[c] - ROW_COUNT_WIDTH'(1);
      end
    end
  end

  // Counters
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    um_vote_reg #(
        .WIDTH(ROW_COUNT_WIDTH)
    ) u_credit_rows (
        .clk,
        .rst_n,
        .load(1'b1),
        .d   (credit_rows_next[c]),
        .q   (credit_rows[c])
    );

    um_vote_reg #(
        .WIDTH(UNIT_WIDTH)
    ) u_grant_counter (
        .clk,
        .rst_n,
        .load(1'b1),
        .d   (grant_counter_next[c]),
        .q   (grant_counter[c])
    );

    um_vote_reg #(
        .WIDTH(ROW_COUNT_WIDTH)
    ) u_rows_available (
        .clk,
        .rst_n,
        .load(1'b1),
        .d   (rows_available_next[c]),
        .q   (rows_available[c])
    );

    um_vote_reg #(
        .WIDTH(UNIT_WIDTH)
    ) u_last_seen (
        .clk,
        .rst_n,
        .load(1'b1),
        .d   (last_seen_next[c]),
        .q   (last_seen[c])
    );
  end

endmodule
