// Ingress crossing in front of the packer's port register, flat ports for the unit testbench
module um_ingress_crossing_tb
  import um_pkg::*;
  import um_packer_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         session,
    input  logic                         session_end,
    input  logic [  ROW_COUNT_WIDTH-1:0] rows_available,
    input  logic                         pop,
    output logic                         core_pending,
    output logic                         core_port_reset,
    output logic                         core_fault,
    output logic                         core_tvalid,
    output logic                         core_tready,
    output logic [       BEAT_WIDTH-1:0] core_tdata,
    output logic [       KEEP_WIDTH-1:0] core_tkeep,
    output logic                         core_tlast,
    output logic [BEAT_PARITY_WIDTH-1:0] core_parity,
    output logic                         head_valid,
    output logic                         head_last,
    output logic                         head_aborted,
    output logic [DWORD_COUNT_WIDTH-1:0] head_dwords,
    output logic [       BEAT_WIDTH-1:0] head_data,
    output logic                         drop_event,
    output logic                         abort_event,
    output logic                         message_taken,
    output logic                         message_cancelled,
    output logic                         framing_fault,
    input  logic                         s_clk,
    input  logic                         s_rst_n,
    input  logic                         s_tvalid,
    output logic                         s_tready,
    input  logic [       BEAT_WIDTH-1:0] s_tdata,
    input  logic [       KEEP_WIDTH-1:0] s_tkeep,
    input  logic                         s_tlast
);

  logic       [1:0]                        entry_valid;
  beat_info_t [1:0]                        entry_info;
  logic       [1:0][       BEAT_WIDTH-1:0] entry_data;
  logic       [1:0][BEAT_PARITY_WIDTH-1:0] entry_parity;
  logic                                    row_consume;

  um_ingress_crossing u_crossing (
      .clk,
      .rst_n,
      .session,
      .core_pending,
      .core_port_reset,
      .core_fault,
      .core_tvalid,
      .core_tready,
      .core_tdata,
      .core_tkeep,
      .core_tlast,
      .core_parity,
      .s_clk,
      .s_rst_n,
      .s_tvalid,
      .s_tready,
      .s_tdata,
      .s_tkeep,
      .s_tlast
  );

  um_packer_ingress u_packer_ingress (
      .clk,
      .rst_n,
      .accept   (session),
      .flush    (session_end),
      .s_tvalid (core_tvalid),
      .s_tready (core_tready),
      .s_tdata  (core_tdata),
      .s_tkeep  (core_tkeep),
      .s_tlast  (core_tlast),
      .rows_available,
      .row_consume,
      .entry_valid,
      .entry_info,
      .entry_data,
      .entry_parity,
      .pop_count({1'b0, pop & entry_valid[0]}),
      .drop_event,
      .abort_event,
      .message_taken,
      .message_cancelled,
      .framing_fault
  );

  assign head_valid   = entry_valid[0];
  assign head_last    = entry_info[0].last;
  assign head_aborted = entry_info[0].aborted;
  assign head_dwords  = entry_info[0].dwords;
  assign head_data    = entry_data[0];

endmodule
