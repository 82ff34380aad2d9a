// Flat-port wrapper of um_registers for the unit test
module um_registers_tb
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ports_open,
    input logic [APB_ADDR_WIDTH-1:0] apb_paddr,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    output logic apb_pready,
    output logic [31:0] apb_prdata,
    output logic apb_pslverr,
    output logic irq,
    output logic [$bits(um_config_t)-1:0] config_regs,
    output logic link_restart,
    output logic retrain_request,
    input logic [$bits(um_status_t)-1:0] status,
    input logic [$bits(um_events_t)-1:0] events
);

  um_config_t config_struct;
  assign config_regs = config_struct;

  um_registers u_registers (
      .clk,
      .rst_n,
      .ports_open,
      .apb_paddr,
      .apb_psel,
      .apb_penable,
      .apb_pwrite,
      .apb_pwdata,
      .apb_pstrb,
      .apb_pprot,
      .apb_pready,
      .apb_prdata,
      .apb_pslverr,
      .irq,
      .config_regs(config_struct),
      .link_restart,
      .retrain_request,
      .status,
      .events
  );

endmodule
