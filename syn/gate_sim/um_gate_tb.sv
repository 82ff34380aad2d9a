// Gate-level reset check of the synthesized um_link netlist from unknown state
`timescale 1ns / 1ps

module um_gate_tb;

  localparam int ResetCycles = 8;
  localparam int WatchCycles = 200;
  localparam int ApbTimeout = 16;
  localparam logic [31:0] BlockId = 32'h554D4C4C;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [255:0] phy_tx_data;
  logic [3:0] phy_tx_idle;
  logic [255:0] phy_rx_data = '0;
  logic [3:0] phy_rx_valid = '0;
  logic [3:0] phy_signal_detect = '0;

  logic [3:0] s_tvalid = '0;
  logic [3:0] s_tready;
  logic [3:0] s_tlast = '0;
  logic [255:0] s_tdata = '0;
  logic [31:0] s_tkeep = '0;

  logic [3:0] m_tvalid;
  logic [3:0] m_tready = '1;
  logic [3:0] m_tlast;
  logic [255:0] m_tdata[4];
  logic [31:0] m_tkeep[4];

  logic [11:0] apb_paddr = '0;
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  logic irq;

  int errors = 0;

  always #6.25 clk = ~clk;

  um_link dut (
      .clk,
      .rst_n,
      .phy_tx_data,
      .phy_tx_idle,
      .phy_rx_data,
      .phy_rx_valid,
      .phy_signal_detect,
      .s_axis0_tvalid(s_tvalid[0]),
      .s_axis0_tready(s_tready[0]),
      .s_axis0_tdata (s_tdata),
      .s_axis0_tkeep (s_tkeep),
      .s_axis0_tlast (s_tlast[0]),
      .s_axis1_tvalid(s_tvalid[1]),
      .s_axis1_tready(s_tready[1]),
      .s_axis1_tdata (s_tdata),
      .s_axis1_tkeep (s_tkeep),
      .s_axis1_tlast (s_tlast[1]),
      .s_axis2_tvalid(s_tvalid[2]),
      .s_axis2_tready(s_tready[2]),
      .s_axis2_tdata (s_tdata),
      .s_axis2_tkeep (s_tkeep),
      .s_axis2_tlast (s_tlast[2]),
      .s_axis3_tvalid(s_tvalid[3]),
      .s_axis3_tready(s_tready[3]),
      .s_axis3_tdata (s_tdata),
      .s_axis3_tkeep (s_tkeep),
      .s_axis3_tlast (s_tlast[3]),
      .m_axis0_tvalid(m_tvalid[0]),
      .m_axis0_tready(m_tready[0]),
      .m_axis0_tdata (m_tdata[0]),
      .m_axis0_tkeep (m_tkeep[0]),
      .m_axis0_tlast (m_tlast[0]),
      .m_axis1_tvalid(m_tvalid[1]),
      .m_axis1_tready(m_tready[1]),
      .m_axis1_tdata (m_tdata[1]),
      .m_axis1_tkeep (m_tkeep[1]),
      .m_axis1_tlast (m_tlast[1]),
      .m_axis2_tvalid(m_tvalid[2]),
      .m_axis2_tready(m_tready[2]),
      .m_axis2_tdata (m_tdata[2]),
      .m_axis2_tkeep (m_tkeep[2]),
      .m_axis2_tlast (m_tlast[2]),
      .m_axis3_tvalid(m_tvalid[3]),
      .m_axis3_tready(m_tready[3]),
      .m_axis3_tdata (m_tdata[3]),
      .m_axis3_tkeep (m_tkeep[3]),
      .m_axis3_tlast (m_tlast[3]),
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
      .irq
  );

  // Control outputs that must be known once reset is released
  function automatic logic [17:0] control_outputs();
    return {s_tready, m_tvalid, phy_tx_idle, apb_pready, irq};
  endfunction

  // Reduction XOR is unknown when any bit is, which avoids $isunknown in Icarus
  task automatic check_known(input string phase);
    logic [17:0] outputs;
    outputs = control_outputs();
    if (^outputs === 1'bx) begin
      errors++;
      if (errors <= 20) begin
        $display("FAIL %0t %s: s_tready=%b m_tvalid=%b phy_tx_idle=%b pready=%b irq=%b", $time,
                 phase, s_tready, m_tvalid, phy_tx_idle, apb_pready, irq);
      end
    end
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    int waited;
    @(negedge clk);
    apb_paddr  = address;
    apb_pwrite = 1'b0;
    apb_psel   = 1'b1;
    @(negedge clk);
    apb_penable = 1'b1;
    waited = 0;
    @(posedge clk);
    while (apb_pready !== 1'b1 && waited < ApbTimeout) begin
      waited++;
      @(posedge clk);
    end
    if (apb_pready !== 1'b1) begin
      errors++;
      $display("FAIL APB read of 0x%03h: no pready after %0d cycles", address, ApbTimeout);
    end
    data = apb_prdata;
    if (^{apb_prdata, apb_pslverr} === 1'bx) begin
      errors++;
      $display("FAIL APB read of 0x%03h: prdata=%h pslverr=%b", address, apb_prdata, apb_pslverr);
    end
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  logic [31:0] read_data;

  initial begin
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    check_known("first cycle after reset");

    // Idle after reset
    for (int cycle = 0; cycle < WatchCycles; cycle++) begin
      @(negedge clk);
      check_known("idle after reset");
    end

    // Block identifier
    apb_read(12'h000, read_data);
    if (read_data !== BlockId) begin
      errors++;
      $display("FAIL ID register read 0x%08h, expected 0x%08h", read_data, BlockId);
    end
    repeat (4) begin
      @(negedge clk);
      check_known("after register read");
    end

    if (errors == 0) begin
      $display("GATE PASS: control outputs known for %0d cycles after reset, ID 0x%08h",
               WatchCycles, read_data);
    end else begin
      $display("GATE FAIL: %0d errors", errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #((ResetCycles + WatchCycles + 100) * 12.5);
    $display("GATE FAIL: watchdog expired");
    $finish;
  end

endmodule
