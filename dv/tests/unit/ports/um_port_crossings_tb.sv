// Port crossings with flat core-side ports for the unit testbench
module um_port_crossings_tb
  import um_pkg::*;
  import um_unpack_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic session,
    output logic [NUM_CLASSES-1:0] ingress_tvalid,
    input logic [NUM_CLASSES-1:0] ingress_tready,
    output logic [NUM_CLASSES-1:0][BEAT_WIDTH-1:0] ingress_tdata,
    output logic [NUM_CLASSES-1:0][KEEP_WIDTH-1:0] ingress_tkeep,
    output logic [NUM_CLASSES-1:0] ingress_tlast,
    output logic [NUM_CLASSES-1:0][BEAT_PARITY_WIDTH-1:0] ingress_parity,
    output logic [NUM_CLASSES-1:0] ingress_fault,
    output logic [NUM_CLASSES-1:0] ingress_pending,
    output logic [NUM_CLASSES-1:0] ingress_port_reset,
    input logic [NUM_CLASSES-1:0][1:0] egress_bank_write,
    input coded_row_t [NUM_CLASSES-1:0][1:0] egress_bank_row,
    output logic [NUM_CLASSES-1:0][1:0][2:0] egress_bank_free,
    output logic [NUM_CLASSES-1:0] egress_run,
    output logic [NUM_CLASSES-1:0] egress_pending,
    output logic [NUM_CLASSES-1:0] egress_stopped,
    output logic [NUM_CLASSES-1:0] egress_drop,
    output logic [NUM_CLASSES-1:0] egress_port_reset,
    input logic s_axis0_clk,
    input logic s_axis0_rst_n,
    input logic s_axis0_tvalid,
    output logic s_axis0_tready,
    input logic [BEAT_WIDTH-1:0] s_axis0_tdata,
    input logic [KEEP_WIDTH-1:0] s_axis0_tkeep,
    input logic s_axis0_tlast,
    input logic s_axis1_clk,
    input logic s_axis1_rst_n,
    input logic s_axis1_tvalid,
    output logic s_axis1_tready,
    input logic [BEAT_WIDTH-1:0] s_axis1_tdata,
    input logic [KEEP_WIDTH-1:0] s_axis1_tkeep,
    input logic s_axis1_tlast,
    input logic s_axis2_clk,
    input logic s_axis2_rst_n,
    input logic s_axis2_tvalid,
    output logic s_axis2_tready,
    input logic [BEAT_WIDTH-1:0] s_axis2_tdata,
    input logic [KEEP_WIDTH-1:0] s_axis2_tkeep,
    input logic s_axis2_tlast,
    input logic s_axis3_clk,
    input logic s_axis3_rst_n,
    input logic s_axis3_tvalid,
    output logic s_axis3_tready,
    input logic [BEAT_WIDTH-1:0] s_axis3_tdata,
    input logic [KEEP_WIDTH-1:0] s_axis3_tkeep,
    input logic s_axis3_tlast,
    input logic m_axis0_clk,
    input logic m_axis0_rst_n,
    output logic m_axis0_tvalid,
    input logic m_axis0_tready,
    output logic [BEAT_WIDTH-1:0] m_axis0_tdata,
    output logic [KEEP_WIDTH-1:0] m_axis0_tkeep,
    output logic m_axis0_tlast,
    output logic m_axis0_tuser,
    input logic m_axis1_clk,
    input logic m_axis1_rst_n,
    output logic m_axis1_tvalid,
    input logic m_axis1_tready,
    output logic [BEAT_WIDTH-1:0] m_axis1_tdata,
    output logic [KEEP_WIDTH-1:0] m_axis1_tkeep,
    output logic m_axis1_tlast,
    output logic m_axis1_tuser,
    input logic m_axis2_clk,
    input logic m_axis2_rst_n,
    output logic m_axis2_tvalid,
    input logic m_axis2_tready,
    output logic [BEAT_WIDTH-1:0] m_axis2_tdata,
    output logic [KEEP_WIDTH-1:0] m_axis2_tkeep,
    output logic m_axis2_tlast,
    output logic m_axis2_tuser,
    input logic m_axis3_clk,
    input logic m_axis3_rst_n,
    output logic m_axis3_tvalid,
    input logic m_axis3_tready,
    output logic [BEAT_WIDTH-1:0] m_axis3_tdata,
    output logic [KEEP_WIDTH-1:0] m_axis3_tkeep,
    output logic m_axis3_tlast,
    output logic m_axis3_tuser
);

  um_port_ingress_if ingress ();
  um_port_egress_if egress ();

  assign ingress.session = session;
  assign ingress.tready = ingress_tready;
  assign ingress_tvalid = ingress.tvalid;
  assign ingress_tdata = ingress.tdata;
  assign ingress_tkeep = ingress.tkeep;
  assign ingress_tlast = ingress.tlast;
  assign ingress_parity = ingress.parity;
  assign ingress_fault = ingress.fault;
  assign ingress_pending = ingress.pending;
  assign ingress_port_reset = ingress.port_reset;
  assign egress.bank_write = egress_bank_write;
  assign egress.bank_row = egress_bank_row;
  assign egress_bank_free = egress.bank_free;
  assign egress_run = egress.run;
  assign egress_pending = egress.pending;
  assign egress_stopped = egress.stopped;
  assign egress_drop = egress.drop;
  assign egress_port_reset = egress.port_reset;

  um_port_crossings u_crossings (
      .clk,
      .rst_n,
      .ingress,
      .egress,
      .s_axis0_clk,
      .s_axis0_rst_n,
      .s_axis0_tvalid,
      .s_axis0_tready,
      .s_axis0_tdata,
      .s_axis0_tkeep,
      .s_axis0_tlast,
      .s_axis1_clk,
      .s_axis1_rst_n,
      .s_axis1_tvalid,
      .s_axis1_tready,
      .s_axis1_tdata,
      .s_axis1_tkeep,
      .s_axis1_tlast,
      .s_axis2_clk,
      .s_axis2_rst_n,
      .s_axis2_tvalid,
      .s_axis2_tready,
      .s_axis2_tdata,
      .s_axis2_tkeep,
      .s_axis2_tlast,
      .s_axis3_clk,
      .s_axis3_rst_n,
      .s_axis3_tvalid,
      .s_axis3_tready,
      .s_axis3_tdata,
      .s_axis3_tkeep,
      .s_axis3_tlast,
      .m_axis0_clk,
      .m_axis0_rst_n,
      .m_axis0_tvalid,
      .m_axis0_tready,
      .m_axis0_tdata,
      .m_axis0_tkeep,
      .m_axis0_tlast,
      .m_axis0_tuser,
      .m_axis1_clk,
      .m_axis1_rst_n,
      .m_axis1_tvalid,
      .m_axis1_tready,
      .m_axis1_tdata,
      .m_axis1_tkeep,
      .m_axis1_tlast,
      .m_axis1_tuser,
      .m_axis2_clk,
      .m_axis2_rst_n,
      .m_axis2_tvalid,
      .m_axis2_tready,
      .m_axis2_tdata,
      .m_axis2_tkeep,
      .m_axis2_tlast,
      .m_axis2_tuser,
      .m_axis3_clk,
      .m_axis3_rst_n,
      .m_axis3_tvalid,
      .m_axis3_tready,
      .m_axis3_tdata,
      .m_axis3_tkeep,
      .m_axis3_tlast,
      .m_axis3_tuser
  );

endmodule
