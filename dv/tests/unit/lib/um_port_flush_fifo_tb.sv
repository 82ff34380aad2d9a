// Port flush driving a crossing FIFO, the port side writing or reading
module um_port_flush_fifo_tb #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter bit PORT_WRITES = 1'b0,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH) + 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             port_clk,
    input  logic             port_rst_n,
    input  logic             core_choice,
    input  logic             port_choice,
    input  logic [WIDTH-1:0] write_data,
    output logic             core_run,
    output logic             port_run,
    output logic             core_enable,
    output logic             port_enable,
    output logic             write_full,
    output logic             read_empty,
    output logic [WIDTH-1:0] read_data
);

  logic                   core_pending;
  logic                   core_zero;
  logic                   port_pending;
  logic                   port_zero;
  logic [COUNT_WIDTH-1:0] write_free;

  um_port_flush u_flush (
      .clk,
      .rst_n,
      .core_pending,
      .core_zero,
      .core_run,
      .port_clk,
      .port_rst_n,
      .port_pending,
      .port_zero,
      .port_run
  );

  // The crossing gates its port side with the port reset
  assign port_enable = port_run && port_rst_n && port_choice
      && (PORT_WRITES ? !write_full : !read_empty);
  assign core_enable = core_run && core_choice && (PORT_WRITES ? !read_empty : !write_full);

  um_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .write_clk(PORT_WRITES ? port_clk : clk),
      .write_zero(PORT_WRITES ? port_zero : core_zero),
      .write_enable(PORT_WRITES ? port_enable : core_enable),
      .write_data,
      .write_full,
      .write_free,
      .read_clk(PORT_WRITES ? clk : port_clk),
      .read_zero(PORT_WRITES ? core_zero : port_zero),
      .read_enable(PORT_WRITES ? core_enable : port_enable),
      .read_empty,
      .read_data
  );

endmodule
