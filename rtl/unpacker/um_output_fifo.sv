// Output FIFO of one message class.
// Rows land with check bits into a ring of four slots, where row r of the class always sits in
// slot r mod 4. The row at the ring head is corrected on its way into the output stage, which
// is kept in three copies, so the port takes its data and valid from flops through a vote only.
// A row that cannot be corrected never leaves the ring, and the class stops in front of it.
module um_output_fifo
  import um_pkg::*;
  import um_unpack_pkg::*;
  import um_secded_pkg::*;
#(
    localparam int unsigned DEPTH = 4,
    localparam int unsigned INDEX_WIDTH = $clog2(DEPTH),
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // Rows landing from the receive buffer, by half of the RAM word
    input  logic                            land_valid,
    input  logic                            land_two,
    input  logic        [  INDEX_WIDTH-1:0] land_slot,
    input  coded_row_t  [ROWS_PER_WORD-1:0] landed_rows,
    input  logic        [ROWS_PER_WORD-1:0] landed_poison,
    // Output
    output logic                            out_valid,
    input  logic                            out_ready,
    output egress_row_t                     out_row,
    // Status
    output logic        [  COUNT_WIDTH-1:0] rows_held,
    output logic                            head_fault,
    output logic                            stopped
);

  typedef struct packed {
    logic [INDEX_WIDTH-1:0] head;
    logic [COUNT_WIDTH-1:0] count;
    logic                   stage_valid;
  } state_t;

  state_t                       state;
  state_t                       state_next;
  coded_row_t                   storage            [DEPTH];
  logic        [     DEPTH-1:0] slot_write;
  coded_row_t                   head_row;
  logic        [ ROW_WIDTH-1:0] head_data;
  row_meta_t                    head_meta;
  logic        [ROW_GROUPS-1:0] group_double;
  logic                         meta_double;
  logic                         head_uncorrectable;
  logic                         ring_empty;
  logic                         first_half;
  logic                         pop;
  logic                         stage_free;
  logic                         moved;
  logic                         stage_load;
  egress_row_t                  stage_next;

  // Ring
  // Landing rows are written into their slots whatever the stage does, so no slot's load
  // depends on the port's tready. A row that goes straight on into the stage is skipped by the
  // head in the same cycle.
  always_comb begin
    slot_write = '0;
    if (land_valid) begin
      slot_write[land_slot] = 1'b1;
      if (land_two) begin
        slot_write[land_slot+INDEX_WIDTH'(1)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (slot_write[slot]) begin
        storage[slot] <= landed_rows[slot%ROWS_PER_WORD];
      end
    end
  end

  // Head correction
  assign head_row = storage[state.head];

  for (genvar group = 0; group < ROW_GROUPS; group++) begin : g_decode
    /* verilator lint_off UNUSEDSIGNAL */
    // A corrected single error needs no report
    logic single_error;
    /* verilator lint_on UNUSEDSIGNAL */

    um_secded_decode u_decode (
        .data(head_row.data[group*SECDED_DATA_WIDTH+:SECDED_DATA_WIDTH]),
        .check(head_row.data_check[group*SECDED_CHECK_WIDTH+:SECDED_CHECK_WIDTH]),
        .corrected_data(head_data[group*SECDED_DATA_WIDTH+:SECDED_DATA_WIDTH]),
        .single_error,
        .double_error(group_double[group])
    );
  end

  // Metadata: a syndrome of one bit names a check bit, any other that names no column is double
  always_comb begin
    logic [ META_CHECK_WIDTH-1:0] syndrome;
    logic [$bits(row_meta_t)-1:0] hit;
    syndrome = meta_check_bits(head_row.meta) ^ head_row.meta_check;
    for (int bit_index = 0; bit_index < $bits(row_meta_t); bit_index++) begin
      hit[bit_index] = syndrome == META_COLUMNS[bit_index];
    end
    head_meta = head_row.meta ^ hit;
    meta_double = syndrome != '0 && hit == '0 &&
        (syndrome & (syndrome - META_CHECK_WIDTH'(1))) != '0;
  end

  assign head_uncorrectable = |group_double || meta_double;

  // Stage
  // The stage takes the corrected head row, or the first landing row when the ring is empty.
  // Its load does not wait for the check, which decides only whether the row counts as moved.
  assign ring_empty = state.count == '0;
  assign first_half = land_slot[0];
  assign pop = state.stage_valid && out_ready;
  assign stage_free = !state.stage_valid || pop;
  assign moved = stage_free && (ring_empty ?
      land_valid && !landed_poison[first_half] : !head_uncorrectable);
  assign stage_load = stage_free && (!ring_empty || land_valid);

  always_comb begin
    if (ring_empty) begin
      stage_next.meta = landed_rows[first_half].meta;
      stage_next.data = landed_rows[first_half].data;
    end else begin
      stage_next.meta = head_meta;
      stage_next.data = head_data;
    end
  end

  // The copies take the vote back in every cycle without a load, so an upset of one is gone
  // after one edge. The stage is data and is not reset.
  um_vote_reg #(
      .WIDTH($bits(egress_row_t))
  ) u_stage (
      .clk,
      .rst_n(1'b1),
      .load (stage_load),
      .d    (stage_next),
      .q    (out_row)
  );

  // Head, count and stage valid
  always_comb begin
    state_next.head = state.head + INDEX_WIDTH'(moved);
    state_next.count = state.count + COUNT_WIDTH'(land_valid) +
        COUNT_WIDTH'(land_valid && land_two) - COUNT_WIDTH'(moved);
    state_next.stage_valid = (state.stage_valid && !pop) || moved;
  end

  um_vote_reg #(
      .WIDTH($bits(state_t))
  ) u_state (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (state_next),
      .q   (state)
  );

  assign out_valid = state.stage_valid;
  assign rows_held = state.count + COUNT_WIDTH'(state.stage_valid);
  assign head_fault = !ring_empty && head_uncorrectable;
  assign stopped = head_fault && !state.stage_valid;

endmodule
