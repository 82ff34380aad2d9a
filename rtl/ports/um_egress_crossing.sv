// Egress crossing of one m_axisN port, in place of the class's output FIFO.
// The core side lands rows with their check bits into two crossing FIFO banks, even rows into
// bank 0 and odd rows into bank 1, and the port side takes them in turn, corrects them and offers
// them from a voted output register. One port flush serves both banks, the drop count and the
// stop flag, which cross back in three copies and are voted on the core side.
module um_egress_crossing
  import um_pkg::*;
  import um_unpack_pkg::*;
#(
    localparam int unsigned BANKS = 2,
    localparam int unsigned BANK_DEPTH = 4,
    localparam int unsigned BANK_COUNT_WIDTH = $clog2(BANK_DEPTH) + 1
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    // Rows from the receive message buffer
    input  logic       [     BANKS-1:0]                       bank_write,
    input  coded_row_t [     BANKS-1:0]                       bank_row,
    output logic       [     BANKS-1:0][BANK_COUNT_WIDTH-1:0] bank_free,
    // Core status
    output logic                                              core_pending,
    output logic                                              core_run,
    output logic                                              core_stopped,
    output logic                                              core_drop,
    output logic                                              core_port_reset,
    // Port
    input  logic                                              m_clk,
    input  logic                                              m_rst_n,
    output logic                                              m_tvalid,
    input  logic                                              m_tready,
    output logic       [BEAT_WIDTH-1:0]                       m_tdata,
    output logic       [KEEP_WIDTH-1:0]                       m_tkeep,
    output logic                                              m_tlast,
    output logic                                              m_tuser
);

  localparam int unsigned COPIES = 3;
  localparam int unsigned DROP_COUNT_WIDTH = 3;

  typedef logic [DROP_COUNT_WIDTH-1:0] count_t;

  function automatic count_t majority(input count_t first, input count_t second,
                                      input count_t third);
    return (first & second) | (first & third) | (second & third);
  endfunction

  function automatic count_t gray_step(input count_t gray);
    count_t binary;
    for (int bit_index = 0; bit_index < DROP_COUNT_WIDTH; bit_index++) begin
      binary[bit_index] = ^(gray >> bit_index);
    end
    binary = binary + DROP_COUNT_WIDTH'(1);
    return binary ^ (binary >> 1);
  endfunction

  logic                    core_zero;
  logic                    port_pending;
  logic                    port_zero;
  logic                    port_run;

  logic       [ BANKS-1:0] bank_empty;
  coded_row_t [ BANKS-1:0] bank_head;
  logic       [ BANKS-1:0] bank_read;
  /* verilator lint_off UNUSEDSIGNAL */
  // The receive buffer's room check uses the free counts alone
  logic       [ BANKS-1:0] bank_full;
  /* verilator lint_on UNUSEDSIGNAL */

  count_t     [COPIES-1:0] drop_count_copy;
  count_t     [COPIES-1:0] drop_count_seen;
  logic       [COPIES-1:0] stop_copy;
  logic       [COPIES-1:0] stop_seen;
  count_t                  drop_count_voted;
  count_t                  drops_counted;
  count_t                  drops_counted_next;
  logic                    stop_voted;
  logic                    port_reset_held;

  // Flush
  um_port_flush u_flush (
      .clk,
      .rst_n,
      .core_pending,
      .core_zero,
      .core_run,
      .port_clk  (m_clk),
      .port_rst_n(m_rst_n),
      .port_pending,
      .port_zero,
      .port_run
  );

  // Banks
  // A landing while the core side does not run is dropped, as the flush drops the contents.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    um_async_fifo #(
        .WIDTH($bits(coded_row_t)),
        .DEPTH(BANK_DEPTH)
    ) u_fifo (
        .write_clk   (clk),
        .write_zero  (core_zero),
        .write_enable(bank_write[bank] && core_run),
        .write_data  (bank_row[bank]),
        .write_full  (bank_full[bank]),
        .write_free  (bank_free[bank]),
        .read_clk    (m_clk),
        .read_zero   (port_zero),
        .read_enable (bank_read[bank]),
        .read_empty  (bank_empty[bank]),
        .read_data   (bank_head[bank])
    );
  end

  // Port side
  um_egress_port u_port (
      .m_clk,
      .m_rst_n,
      .port_pending,
      .port_zero,
      .port_run,
      .bank_empty,
      .bank_head,
      .bank_read,
      .drop_count_copy,
      .stop_copy,
      .m_tvalid,
      .m_tready,
      .m_tdata,
      .m_tkeep,
      .m_tlast,
      .m_tuser
  );

  // Drop count and stop flag crossings
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    um_sync #(
        .WIDTH(DROP_COUNT_WIDTH),
        .GRAY_CODED(1'b1)
    ) u_drop_count_sync (
        .clk     (clk),
        .rst_n   (1'b1),
        .async_in(drop_count_copy[copy]),
        .sync_out(drop_count_seen[copy])
    );

    um_sync u_stop_sync (
        .clk     (clk),
        .rst_n   (1'b1),
        .async_in(stop_copy[copy]),
        .sync_out(stop_seen[copy])
    );
  end

  assign drop_count_voted = majority(drop_count_seen[0], drop_count_seen[1], drop_count_seen[2]);
  assign stop_voted = (stop_seen[0] && stop_seen[1]) || (stop_seen[0] && stop_seen[2]) ||
      (stop_seen[1] && stop_seen[2]);

  // Drops counted on the core side
  // The core copy follows the port's count one step per cycle and is held at zero while the
  // flush is pending, when the crossed count means nothing.
  assign core_drop = core_run && drop_count_voted != drops_counted;

  always_comb begin
    drops_counted_next = '0;
    if (core_run) begin
      drops_counted_next = core_drop ? gray_step(drops_counted) : drops_counted;
    end
  end

  um_vote_reg #(
      .WIDTH(DROP_COUNT_WIDTH)
  ) u_drops_counted (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (drops_counted_next),
      .q   (drops_counted)
  );

  assign core_stopped = core_run && stop_voted;

  // Port reset status
  // The reset input is taken into a flop of the port clock first, so that only a flop output
  // enters the synchronizer.
  always_ff @(posedge m_clk) begin
    port_reset_held <= !m_rst_n;
  end

  um_sync u_port_reset_sync (
      .clk     (clk),
      .rst_n   (1'b1),
      .async_in(port_reset_held),
      .sync_out(core_port_reset)
  );

endmodule
