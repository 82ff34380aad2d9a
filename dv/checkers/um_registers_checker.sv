// Assertions on the APB slave, the pulses and the interrupt
module um_registers_checker
  import um_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      ports_open,
    input logic                      apb_psel,
    input logic                      apb_penable,
    input logic                      apb_pwrite,
    input logic                      apb_pready,
    input logic [              31:0] apb_prdata,
    input logic                      apb_pslverr,
    input logic                      irq,
    input logic                      link_restart,
    input logic                      retrain_request,
    input logic [NUM_IRQ_CAUSES-1:0] irq_status,
    input logic [NUM_IRQ_CAUSES-1:0] irq_enable
);

  // The counter words are decoded as one run from LANE_CORRECTED0 to RECEIVE_DISCARDED
  if (REG_LANE_BLOCK_ERRORS != REG_LANE_CORRECTED + 12'(4 * NUM_LANES) ||
      REG_COUNTERS != REG_LANE_BLOCK_ERRORS + 12'(4 * NUM_LANES) ||
      REG_LANE_UNCORRECTABLE != REG_COUNTERS + 12'(4 * NUM_COUNTERS) ||
      REG_RECEIVE_DISCARDED != REG_LANE_UNCORRECTABLE + 12'(4 * NUM_LANES)) begin : g_counter_run
    $error("counter registers are not contiguous");
  end

  // Checks start after a reset of two cycles
  logic reset_seen;
  logic checking;

  um_reset_seen u_reset_seen (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen),
      .checking(checking)
  );

  // APB protocol
  // The master's own rules, and pready against its access phase, are judged at the ports by
  // um_link_checker.
  wait_in_first_access_cycle :
  assert property (@(posedge clk) disable iff (!checking) apb_psel && !apb_penable |=> !apb_pready);
  ready_after_wait :
  assert property (@(posedge clk) disable iff (!checking)
      apb_psel && apb_penable && !apb_pready && ports_open && rst_n |=> apb_pready);
  error_with_ready :
  assert property (@(posedge clk) disable iff (!reset_seen) apb_pslverr |-> apb_pready);
  read_data_quiet :
  assert property (@(posedge clk) disable iff (!reset_seen)
      !(apb_pready && !apb_pwrite) |-> apb_prdata == '0);

  // Closed ports
  // An access decoded in the last open cycle still completes.
  ready_after_open :
  assert property (@(posedge clk) disable iff (!checking) apb_pready |-> $past(ports_open));
  no_access_while_closed :
  assert property (@(posedge clk) disable iff (!checking)
      apb_psel && apb_penable && !apb_pready && !ports_open |=> !apb_pready);

  // Reset
  quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !apb_pready && !irq);

  // Pulses last one cycle
  restart_single :
  assert property (@(posedge clk) disable iff (!checking) link_restart |=> !link_restart);
  retrain_single :
  assert property (@(posedge clk) disable iff (!checking) retrain_request |=> !retrain_request);

  // Level interrupt
  irq_level :
  assert property (@(posedge clk) disable iff (!checking) irq == |(irq_status & irq_enable));

endmodule

bind um_registers um_registers_checker u_registers_checker (
    .clk,
    .rst_n,
    .ports_open,
    .apb_psel,
    .apb_penable,
    .apb_pwrite,
    .apb_pready,
    .apb_prdata,
    .apb_pslverr,
    .irq,
    .link_restart,
    .retrain_request,
    .irq_status,
    .irq_enable
);
