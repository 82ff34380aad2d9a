// The four ingress and four egress crossings of the message ports, laid out as one unit
module um_port_crossings
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Core side
    um_port_ingress_if.crossing ingress,
    um_port_egress_if.crossing egress,
    // s_axis0
    input logic s_axis0_clk,
    input logic s_axis0_rst_n,
    input logic s_axis0_tvalid,
    output logic s_axis0_tready,
    input logic [BEAT_WIDTH-1:0] s_axis0_tdata,
    input logic [KEEP_WIDTH-1:0] s_axis0_tkeep,
    input logic s_axis0_tlast,
    // s_axis1
    input logic s_axis1_clk,
    input logic s_axis1_rst_n,
    input logic s_axis1_tvalid,
    output logic s_axis1_tready,
    input logic [BEAT_WIDTH-1:0] s_axis1_tdata,
    input logic [KEEP_WIDTH-1:0] s_axis1_tkeep,
    input logic s_axis1_tlast,
    // s_axis2
    input logic s_axis2_clk,
    input logic s_axis2_rst_n,
    input logic s_axis2_tvalid,
    output logic s_axis2_tready,
    input logic [BEAT_WIDTH-1:0] s_axis2_tdata,
    input logic [KEEP_WIDTH-1:0] s_axis2_tkeep,
    input logic s_axis2_tlast,
    // s_axis3
    input logic s_axis3_clk,
    input logic s_axis3_rst_n,
    input logic s_axis3_tvalid,
    output logic s_axis3_tready,
    input logic [BEAT_WIDTH-1:0] s_axis3_tdata,
    input logic [KEEP_WIDTH-1:0] s_axis3_tkeep,
    input logic s_axis3_tlast,
    // m_axis0
    input logic m_axis0_clk,
    input logic m_axis0_rst_n,
    output logic m_axis0_tvalid,
    input logic m_axis0_tready,
    output logic [BEAT_WIDTH-1:0] m_axis0_tdata,
    output logic [KEEP_WIDTH-1:0] m_axis0_tkeep,
    output logic m_axis0_tlast,
    output logic m_axis0_tuser,
    // m_axis1
    input logic m_axis1_clk,
    input logic m_axis1_rst_n,
    output logic m_axis1_tvalid,
    input logic m_axis1_tready,
    output logic [BEAT_WIDTH-1:0] m_axis1_tdata,
    output logic [KEEP_WIDTH-1:0] m_axis1_tkeep,
    output logic m_axis1_tlast,
    output logic m_axis1_tuser,
    // m_axis2
    input logic m_axis2_clk,
    input logic m_axis2_rst_n,
    output logic m_axis2_tvalid,
    input logic m_axis2_tready,
    output logic [BEAT_WIDTH-1:0] m_axis2_tdata,
    output logic [KEEP_WIDTH-1:0] m_axis2_tkeep,
    output logic m_axis2_tlast,
    output logic m_axis2_tuser,
    // m_axis3
    input logic m_axis3_clk,
    input logic m_axis3_rst_n,
    output logic m_axis3_tvalid,
    input logic m_axis3_tready,
    output logic [BEAT_WIDTH-1:0] m_axis3_tdata,
    output logic [KEEP_WIDTH-1:0] m_axis3_tkeep,
    output logic m_axis3_tlast,
    output logic m_axis3_tuser
);

  logic [NUM_CLASSES-1:0]                 s_clk;
  logic [NUM_CLASSES-1:0]                 s_rst_n;
  logic [NUM_CLASSES-1:0]                 s_tvalid;
  logic [NUM_CLASSES-1:0]                 s_tready;
  logic [NUM_CLASSES-1:0][BEAT_WIDTH-1:0] s_tdata;
  logic [NUM_CLASSES-1:0][KEEP_WIDTH-1:0] s_tkeep;
  logic [NUM_CLASSES-1:0]                 s_tlast;
  logic [NUM_CLASSES-1:0]                 m_clk;
  logic [NUM_CLASSES-1:0]                 m_rst_n;
  logic [NUM_CLASSES-1:0]                 m_tvalid;
  logic [NUM_CLASSES-1:0]                 m_tready;
  logic [NUM_CLASSES-1:0][BEAT_WIDTH-1:0] m_tdata;
  logic [NUM_CLASSES-1:0][KEEP_WIDTH-1:0] m_tkeep;
  logic [NUM_CLASSES-1:0]                 m_tlast;
  logic [NUM_CLASSES-1:0]                 m_tuser;

  // Input ports by class
  assign s_clk = {s_axis3_clk, s_axis2_clk, s_axis1_clk, s_axis0_clk};
  assign s_rst_n = {s_axis3_rst_n, s_axis2_rst_n, s_axis1_rst_n, s_axis0_rst_n};
  assign s_tvalid = {s_axis3_tvalid, s_axis2_tvalid, s_axis1_tvalid, s_axis0_tvalid};
  assign s_tdata = {s_axis3_tdata, s_axis2_tdata, s_axis1_tdata, s_axis0_tdata};
  assign s_tkeep = {s_axis3_tkeep, s_axis2_tkeep, s_axis1_tkeep, s_axis0_tkeep};
  assign s_tlast = {s_axis3_tlast, s_axis2_tlast, s_axis1_tlast, s_axis0_tlast};
  assign {s_axis3_tready, s_axis2_tready, s_axis1_tready, s_axis0_tready} = s_tready;

  // Output ports by class
  assign m_clk = {m_axis3_clk, m_axis2_clk, m_axis1_clk, m_axis0_clk};
  assign m_rst_n = {m_axis3_rst_n, m_axis2_rst_n, m_axis1_rst_n, m_axis0_rst_n};
  assign m_tready = {m_axis3_tready, m_axis2_tready, m_axis1_tready, m_axis0_tready};
  assign {m_axis3_tvalid, m_axis2_tvalid, m_axis1_tvalid, m_axis0_tvalid} = m_tvalid;
  assign {m_axis3_tdata, m_axis2_tdata, m_axis1_tdata, m_axis0_tdata} = m_tdata;
  assign {m_axis3_tkeep, m_axis2_tkeep, m_axis1_tkeep, m_axis0_tkeep} = m_tkeep;
  assign {m_axis3_tlast, m_axis2_tlast, m_axis1_tlast, m_axis0_tlast} = m_tlast;
  assign {m_axis3_tuser, m_axis2_tuser, m_axis1_tuser, m_axis0_tuser} = m_tuser;

  for (genvar port = 0; port < NUM_CLASSES; port++) begin : g_ingress
    um_ingress_crossing u_crossing (
        .clk,
        .rst_n,
        .session(ingress.session),
        .core_pending(ingress.pending[port]),
        .core_port_reset(ingress.port_reset[port]),
        .core_fault(ingress.fault[port]),
        .core_tvalid(ingress.tvalid[port]),
        .core_tready(ingress.tready[port]),
        .core_tdata(ingress.tdata[port]),
        .core_tkeep(ingress.tkeep[port]),
        .core_tlast(ingress.tlast[port]),
        .core_parity(ingress.parity[port]),
        .s_clk(s_clk[port]),
        .s_rst_n(s_rst_n[port]),
        .s_tvalid(s_tvalid[port]),
        .s_tready(s_tready[port]),
        .s_tdata(s_tdata[port]),
        .s_tkeep(s_tkeep[port]),
        .s_tlast(s_tlast[port])
    );
  end

  for (genvar port = 0; port < NUM_CLASSES; port++) begin : g_egress
    um_egress_crossing u_crossing (
        .clk,
        .rst_n,
        .bank_write(egress.bank_write[port]),
        .bank_row(egress.bank_row[port]),
        .bank_free(egress.bank_free[port]),
        .core_pending(egress.pending[port]),
        .core_run(egress.run[port]),
        .core_stopped(egress.stopped[port]),
        .core_drop(egress.drop[port]),
        .core_port_reset(egress.port_reset[port]),
        .m_clk(m_clk[port]),
        .m_rst_n(m_rst_n[port]),
        .m_tvalid(m_tvalid[port]),
        .m_tready(m_tready[port]),
        .m_tdata(m_tdata[port]),
        .m_tkeep(m_tkeep[port]),
        .m_tlast(m_tlast[port]),
        .m_tuser(m_tuser[port])
    );
  end

endmodule
