// Assertions on an egress crossing: landing order, row order, the output handshake, the stop,
// the closed port after a core reset, the drop count and the copies
module um_egress_crossing_checker
  import um_unpack_pkg::*;
  import um_secded_pkg::*;
#(
    parameter int unsigned BANKS = 2,
    parameter int unsigned COPIES = 3,
    parameter int unsigned STATE_WIDTH = 9,
    parameter int unsigned OUTPUT_WIDTH = 261,
    parameter int unsigned DROP_COUNT_WIDTH = 3
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic       [           BANKS-1:0]                       bank_write,
    input coded_row_t [           BANKS-1:0]                       bank_row,
    input logic       [           BANKS-1:0]                       bank_full,
    input logic                                                    core_zero,
    input logic                                                    core_run,
    input logic                                                    core_stopped,
    input logic                                                    core_drop,
    input logic       [          COPIES-1:0][DROP_COUNT_WIDTH-1:0] drops_counted_copy,
    input logic                                                    m_clk,
    input logic                                                    m_rst_n,
    input logic                                                    m_tvalid,
    input logic                                                    m_tready,
    input logic       [    OUTPUT_WIDTH-1:0]                       beat,
    input logic                                                    port_pending,
    input logic                                                    port_zero,
    input logic                                                    port_run,
    input coded_row_t [           BANKS-1:0]                       bank_head,
    input logic                                                    head_bank,
    input logic                                                    valid,
    input logic                                                    stop,
    input logic       [DROP_COUNT_WIDTH-1:0]                       drop_count,
    input logic                                                    moved,
    input logic                                                    drop_read,
    input logic                                                    closing_load,
    input logic                                                    move_held,
    input logic       [          COPIES-1:0][     STATE_WIDTH-1:0] state_copy,
    input logic       [          COPIES-1:0][    OUTPUT_WIDTH-1:0] output_copy
);

  localparam int unsigned RING = 16;
  // The output register holds TUSER above the row's metadata and data
  localparam int unsigned ROW_BITS = $bits(egress_row_t);

  // A test that plants upsets runs with +um_egress_crossing_upsets, which turns off the checks
  // that copies agree. Every other check stays on.
  bit upsets_injected;

  initial begin
    upsets_injected = $test$plusargs("um_egress_crossing_upsets");
  end

  function automatic logic counted_edge();
    return $realtime > 0.0;
  endfunction

  // The coverage build counts every disable iff and warns that the time read in counted_edge()
  // may be evaluated twice. Reading the time twice in one step gives the same value.
  /* verilator lint_off SIDEEFFECT */

  function automatic logic [DROP_COUNT_WIDTH-1:0] gray_step(
      input logic [DROP_COUNT_WIDTH-1:0] gray);
    logic [DROP_COUNT_WIDTH-1:0] binary;
    for (int bit_index = 0; bit_index < DROP_COUNT_WIDTH; bit_index++) begin
      binary[bit_index] = ^(gray >> bit_index);
    end
    binary = binary + DROP_COUNT_WIDTH'(1);
    return binary ^ (binary >> 1);
  endfunction

  // Decode of a row written out from the code's columns, apart from the design's syndrome stage
  function automatic logic [SECDED_CHECK_WIDTH-1:0] check_bits(
      input logic [SECDED_DATA_WIDTH-1:0] data);
    logic [SECDED_CHECK_WIDTH-1:0] check;
    check = '0;
    for (int bit_index = 0; bit_index < SECDED_DATA_WIDTH; bit_index++) begin
      if (data[bit_index]) begin
        check ^= SECDED_COLUMNS[bit_index];
      end
    end
    return check;
  endfunction

  function automatic logic row_uncorrectable(input coded_row_t row);
    logic [SECDED_CHECK_WIDTH-1:0] syndrome;
    logic [  META_CHECK_WIDTH-1:0] meta_syndrome;
    logic                          located;
    logic                          failed;
    failed = 1'b0;
    for (int group = 0; group < ROW_GROUPS; group++) begin
      syndrome = check_bits(row.data[group*SECDED_DATA_WIDTH+:SECDED_DATA_WIDTH]) ^
          row.data_check[group*SECDED_CHECK_WIDTH+:SECDED_CHECK_WIDTH];
      located = $countones(syndrome) <= 1;
      for (int bit_index = 0; bit_index < SECDED_DATA_WIDTH; bit_index++) begin
        located |= syndrome == SECDED_COLUMNS[bit_index];
      end
      failed |= !located;
    end
    meta_syndrome = meta_check_bits(row.meta) ^ row.meta_check;
    located = $countones(meta_syndrome) <= 1;
    for (int bit_index = 0; bit_index < $bits(row_meta_t); bit_index++) begin
      located |= meta_syndrome == META_COLUMNS[bit_index];
    end
    return failed || !located;
  endfunction

  // Core side
  /* verilator lint_off UNUSEDSIGNAL */
  logic reset_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic checking;
  logic expected_bank;

  um_reset_seen u_reset_seen (
      .clk,
      .rst_n,
      .reset_seen,
      .checking
  );

  // Row r lands in bank r mod 2, so two rows in one cycle are an even row and the odd one after it
  always_ff @(posedge clk) begin
    if (!rst_n || core_zero) begin
      expected_bank <= 1'b0;
    end else if (bank_write == 2'b01 || bank_write == 2'b10) begin
      expected_bank <= !expected_bank;
    end
  end

  a_land_runs :
  assert property (@(posedge clk) disable iff (!checking) bank_write != '0 |-> core_run);
  a_land_order :
  assert property (@(posedge clk) disable iff (!checking)
      bank_write != '0 && core_run |->
      (bank_write == 2'b11 && !expected_bank) || bank_write == (2'b01 << expected_bank));
  a_core_flags_run :
  assert property (@(posedge clk) disable iff (!checking) core_stopped || core_drop |-> core_run);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_land
    a_land_room :
    assert property (@(posedge clk) disable iff (!checking)
        bank_write[bank] && core_run |-> !bank_full[bank]);
  end

  a_drops_counted_copies_agree :
  assert property (@(posedge clk) disable iff (!checking || upsets_injected)
      drops_counted_copy[0] == drops_counted_copy[1] &&
      drops_counted_copy[1] == drops_counted_copy[2]);

  // Row order
  // A ghost of the rows landed since the core side last zeroed, and of the rows taken since the
  // port side last zeroed. The flush never lands a row or takes one between the two zeros.
  /* verilator lint_off PROCASSINIT */
  logic        core_zeroed = 1'b0;
  logic        port_zeroed = 1'b0;
  int unsigned land_serial = 0;
  int unsigned take_serial = 0;
  egress_row_t landed             [RING];
  logic        landed_poisoned    [RING];
  // Rows the checker judged, which a test reads to see that the checks ran
  int unsigned checked_rows = 0;
  // Port cycles in which a row waited only for its syndrome register to agree
  int unsigned held_moves = 0;
  /* verilator lint_on PROCASSINIT */
  coded_row_t  head_row;
  egress_row_t head_expected;
  logic        head_poisoned;
  logic        known;

  always_ff @(posedge clk) begin
    if (counted_edge()) begin
      if (core_zero) begin
        core_zeroed <= 1'b1;
        land_serial <= 0;
      end else if (core_run) begin
        if (bank_write == 2'b11) begin
          landed[land_serial%RING] <= '{meta: bank_row[0].meta, data: bank_row[0].data};
          landed_poisoned[land_serial%RING] <= row_uncorrectable(bank_row[0]);
          landed[(land_serial+1)%RING] <= '{meta: bank_row[1].meta, data: bank_row[1].data};
          landed_poisoned[(land_serial+1)%RING] <= row_uncorrectable(bank_row[1]);
          land_serial <= land_serial + 2;
        end else if (bank_write != '0) begin
          landed[land_serial%RING] <= '{
              meta: bank_row[bank_write[1]].meta,
              data: bank_row[bank_write[1]].data
          };
          landed_poisoned[land_serial%RING] <= row_uncorrectable(bank_row[bank_write[1]]);
          land_serial <= land_serial + 1;
        end
      end
    end
  end

  assign known = core_zeroed && port_zeroed;
  assign head_row = bank_head[head_bank];
  assign head_expected = landed[take_serial%RING];
  assign head_poisoned = landed_poisoned[take_serial%RING];

  always_ff @(posedge m_clk) begin
    if (counted_edge()) begin
      if (move_held) begin
        held_moves <= held_moves + 1;
      end
      if (port_zero) begin
        port_zeroed <= 1'b1;
        take_serial <= 0;
      end else if (moved || drop_read) begin
        take_serial <= take_serial + 1;
        if (known) begin
          checked_rows <= checked_rows + 1;
        end
      end
    end
  end

  a_take_landed :
  assert property (@(posedge m_clk) disable iff (!counted_edge())
      known && (moved || drop_read) |-> take_serial < land_serial);
  a_take_bank :
  assert property (@(posedge m_clk) disable iff (!counted_edge())
      known && (moved || drop_read) |-> head_bank == take_serial[0]);
  a_take_not_poisoned :
  assert property (@(posedge m_clk) disable iff (!counted_edge())
      known && (moved || drop_read) |-> !head_poisoned);
  a_uncorrectable_stays :
  assert property (@(posedge m_clk) disable iff (!counted_edge())
      moved || drop_read |-> !row_uncorrectable(
      head_row
  ));
  a_move_in_order :
  assert property (@(posedge m_clk) disable iff (!counted_edge())
      known && moved |=> beat[ROW_BITS-1:0] == $past(
      head_expected
  ) && !beat[ROW_BITS]);

  // Output handshake
  /* verilator lint_off PROCASSINIT */
  logic port_started = 1'b0;
  logic port_copies_settled = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge m_clk) begin
    if (counted_edge()) begin
      port_copies_settled <= 1'b1;
      if (port_zero) begin
        port_started <= 1'b1;
      end
    end
  end

  a_no_handshake_in_reset :
  assert property (@(posedge m_clk) disable iff (!counted_edge()) !m_rst_n |-> !m_tvalid);
  a_beat_held :
  assert property (@(posedge m_clk) disable iff (!port_started)
      m_tvalid && !m_tready |=> !m_rst_n || (m_tvalid && $stable(
      beat
  )));
  a_valid_from_move :
  assert property (@(posedge m_clk) disable iff (!port_started) !$past(
      valid
  ) && valid |-> $past(
      moved || closing_load
  ));
  a_run_not_zero :
  assert property (@(posedge m_clk) disable iff (!counted_edge()) !(port_run && port_zero));

  // Stop
  a_stop_holds :
  assert property (@(posedge m_clk) disable iff (!port_started) stop && !port_zero |=> stop);
  a_stopped_no_take :
  assert property (@(posedge m_clk) disable iff (!port_started) stop |-> !moved && !drop_read);

  // Drop count: one Gray step at most outside the cycle after a zero
  a_drop_count_step :
  assert property (@(posedge m_clk) disable iff (!port_started) !port_zero |=> drop_count == $past(
      drop_count
  ) || drop_count == gray_step(
      $past(drop_count)
  ));

  // Copies agree from the second port edge, when each has taken the vote once
  a_state_copies_agree :
  assert property (@(posedge m_clk) disable iff (!port_copies_settled || upsets_injected)
      state_copy[0] == state_copy[1] && state_copy[1] == state_copy[2]);
  a_output_copies_agree :
  assert property (@(posedge m_clk) disable iff (!port_copies_settled || upsets_injected)
      output_copy[0] == output_copy[1] && output_copy[1] == output_copy[2]);

  // Closed after a core reset
  // The reset edge is the first clk edge at which the crossing's own reset is low. From the
  // fifth port edge after it until the port runs, the port offers at most the beat it held.
  /* verilator lint_off PROCASSINIT */
  realtime                        reset_edge_time = -1.0;
  realtime                        reset_edge_counted = -1.0;
  logic                           reset_low_before = 1'b0;
  int unsigned                    edges_after_reset = 0;
  logic                           run_after_reset = 1'b1;
  logic                           offered_before = 1'b0;
  logic                           taken_before = 1'b0;
  logic        [OUTPUT_WIDTH-1:0] beat_before = '0;
  logic                           reset_in_flush = 1'b0;
  // Port edges judged inside a closed window, which a test reads to see that the check ran
  int unsigned                    closed_edges = 0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (counted_edge()) begin
      reset_low_before <= !rst_n;
      if (!rst_n && !reset_low_before) begin
        reset_edge_time <= $realtime;
      end
    end
  end

  always_ff @(posedge m_clk) begin
    logic closed;
    if (counted_edge()) begin
      closed = 1'b0;
      if (reset_edge_time >= 0.0 && reset_edge_time < $realtime) begin
        if (reset_edge_time != reset_edge_counted) begin
          reset_edge_counted <= reset_edge_time;
          edges_after_reset  <= 1;
          run_after_reset    <= port_run;
        end else begin
          closed = edges_after_reset + 1 >= 5 && !run_after_reset;
          edges_after_reset <= edges_after_reset + 1;
          run_after_reset   <= run_after_reset || port_run;
        end
      end
      if (closed) begin
        closed_edges <= closed_edges + 1;
        if (m_tvalid) begin
          a_closed_holds :
          assert (offered_before && !taken_before && beat == beat_before)
          else $error("a beat offered after the fifth port edge of a core reset was not held");
        end
      end
      if (reset_in_flush && m_tvalid) begin
        a_reset_in_flush_quiet :
        assert (1'b0)
        else $error("a beat offered between a port reset during a flush and its end");
      end
      reset_in_flush <= !port_run && (reset_in_flush || (!m_rst_n && port_pending));
      offered_before <= m_tvalid;
      taken_before <= m_tvalid && m_tready;
      beat_before <= beat;
    end
  end

  /* verilator lint_on SIDEEFFECT */

endmodule

bind um_egress_crossing um_egress_crossing_checker u_checker (
    .clk,
    .rst_n,
    .bank_write,
    .bank_row,
    .bank_full,
    .core_zero,
    .core_run,
    .core_stopped,
    .core_drop,
    .drops_counted_copy({
      u_drops_counted.copy2_q, u_drops_counted.copy1_q, u_drops_counted.copy0_q
    }),
    .m_clk,
    .m_rst_n,
    .m_tvalid,
    .m_tready,
    .beat(u_port.out),
    .port_pending,
    .port_zero,
    .port_run,
    .bank_head,
    .head_bank(u_port.state.bank),
    .valid(u_port.state.valid),
    .stop(u_port.state.stop),
    .drop_count(u_port.state.drop_count),
    .moved(u_port.moved),
    .drop_read(u_port.drop_read),
    .closing_load(u_port.closing_load),
    .move_held(u_port.running && !u_port.stop_set && !u_port.head_checked &&
               !u_port.bank_empty[u_port.state.bank]),
    .state_copy(u_port.state_copy),
    .output_copy({u_port.u_output.copy2_q, u_port.u_output.copy1_q, u_port.u_output.copy0_q})
);
