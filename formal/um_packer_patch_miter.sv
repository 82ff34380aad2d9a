// Miter of the packer arbiter against a mutated copy, each driving its own flit buffer
module um_packer_patch_miter
  import um_pkg::*;
  import um_packer_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        accept,
    input logic                                        flush,
    input logic [NUM_CLASSES-1:0]                      s_tvalid,
    input logic [NUM_CLASSES-1:0][     KEEP_WIDTH-1:0] s_tkeep,
    input logic [NUM_CLASSES-1:0]                      s_tlast,
    input logic [NUM_CLASSES-1:0][ROW_COUNT_WIDTH-1:0] rows_available,
    input logic [            7:0]                      pause_timeout,
    input logic                                        out_ready
);

  // Message data never steers the framing, so every beat carries zeros and the data
  // registers drop out of the proof
  localparam logic [NUM_CLASSES-1:0][1:0][BEAT_WIDTH-1:0] NO_DATA = '0;
  localparam logic [NUM_CLASSES-1:0][1:0][BEAT_PARITY_WIDTH-1:0] NO_PARITY = '0;

  logic       [       NUM_CLASSES-1:0]      s_tready;
  logic       [       NUM_CLASSES-1:0]      row_consume;
  logic       [       NUM_CLASSES-1:0][1:0] entry_valid;
  beat_info_t [       NUM_CLASSES-1:0][1:0] entry_info;
  logic       [       NUM_CLASSES-1:0][1:0] pop_count;
  logic       [       NUM_CLASSES-1:0][1:0] pop_count_mutant;
  logic       [       NUM_CLASSES-1:0]      drop_event;
  logic       [       NUM_CLASSES-1:0]      abort_event;
  logic       [       NUM_CLASSES-1:0]      message_taken;
  logic       [       NUM_CLASSES-1:0]      message_cancelled;
  plan_t                                    plan;
  plan_t                                    plan_mutant;
  logic       [                   1:0]      buffer_full;
  logic       [                   1:0]      buffer_full_mutant;
  logic                                     present_buffer;
  logic                                     present_buffer_mutant;
  logic       [  BEAT_INDEX_WIDTH-1:0]      present_beat;
  logic       [  BEAT_INDEX_WIDTH-1:0]      present_beat_mutant;
  logic                                     flit_taken;
  logic                                     flit_taken_mutant;
  logic       [RECORD_COUNT_WIDTH-1:0]      message_ends;
  logic       [RECORD_COUNT_WIDTH-1:0]      message_ends_mutant;
  logic                                     out_valid;
  logic                                     out_valid_mutant;
  logic       [        BEAT_WIDTH-1:0]      out_data;
  logic       [        BEAT_WIDTH-1:0]      out_data_mutant;
  logic                                     out_last;
  logic                                     out_last_mutant;
  plan_t                                    plan_masked;
  plan_t                                    plan_mutant_masked;

  // Ingress shared by both arbiters, popped by the original
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_ingress
    /* verilator lint_off PINCONNECTEMPTY */
    um_packer_ingress u_ingress (
        .clk,
        .rst_n,
        .accept,
        .flush,
        .s_tvalid         (s_tvalid[c]),
        .s_tready         (s_tready[c]),
        .s_tdata          ('0),
        .s_tkeep          (s_tkeep[c]),
        .s_tlast          (s_tlast[c]),
        .rows_available   (rows_available[c]),
        .row_consume      (row_consume[c]),
        .entry_valid      (entry_valid[c]),
        .entry_info       (entry_info[c]),
        .entry_data       (),
        .entry_parity     (),
        .pop_count        (pop_count[c]),
        .drop_event       (drop_event[c]),
        .abort_event      (abort_event[c]),
        .message_taken    (message_taken[c]),
        .message_cancelled(message_cancelled[c])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  um_packer_arbiter u_original (
      .clk,
      .rst_n,
      .flush,
      .pause_timeout,
      .entry_valid,
      .entry_info,
      .pop_count,
      .buffer_full,
      .present_buffer,
      .present_beat,
      .plan
  );

  um_packer_arbiter_mutant u_mutant (
      .clk,
      .rst_n,
      .flush,
      .pause_timeout,
      .entry_valid,
      .entry_info,
      .pop_count     (pop_count_mutant),
      .buffer_full   (buffer_full_mutant),
      .present_buffer(present_buffer_mutant),
      .present_beat  (present_beat_mutant),
      .plan          (plan_mutant)
  );

  um_packer_flit_buffer u_buffer (
      .clk,
      .rst_n,
      .flush,
      .plan,
      .entry_data        (NO_DATA),
      .entry_parity      (NO_PARITY),
      .buffer_full,
      .present_buffer,
      .present_beat,
      .flit_taken,
      .taken_message_ends(message_ends),
      .out_valid,
      .out_ready,
      .out_data,
      .out_parity        (),
      .out_last
  );

  um_packer_flit_buffer u_buffer_mutant (
      .clk,
      .rst_n,
      .flush,
      .plan              (plan_mutant),
      .entry_data        (NO_DATA),
      .entry_parity      (NO_PARITY),
      .buffer_full       (buffer_full_mutant),
      .present_buffer    (present_buffer_mutant),
      .present_beat      (present_beat_mutant),
      .flit_taken        (flit_taken_mutant),
      .taken_message_ends(message_ends_mutant),
      .out_valid         (out_valid_mutant),
      .out_ready,
      .out_data          (out_data_mutant),
      .out_parity        (),
      .out_last          (out_last_mutant)
  );

  // Plans without their patch fields
  always_comb begin
    plan_masked                    = plan;
    plan_masked.patch              = 1'b0;
    plan_masked.patch_index        = '0;
    plan_masked.patch_class        = '0;
    plan_mutant_masked             = plan_mutant;
    plan_mutant_masked.patch       = 1'b0;
    plan_mutant_masked.patch_index = '0;
    plan_mutant_masked.patch_class = '0;
  end

`ifdef UM_FORMAL

  // Reset first, then the solver may reset again at any cycle
  logic formal_started = 1'b0;

  always_ff @(posedge clk) begin
    formal_started <= 1'b1;
  end

  always_comb begin
    if (!formal_started) begin
      assume (!rst_n);
    end
  end

  always_comb begin
    if (formal_started && rst_n) begin
      same_pops : assert (pop_count_mutant == pop_count);
      same_plans : assert (plan_mutant_masked == plan_masked);
      same_flit_valid : assert (out_valid_mutant == out_valid && out_last_mutant == out_last);
      same_flit_data : assert (out_data_mutant == out_data);
      same_buffer_state :
      assert (buffer_full_mutant == buffer_full
          && present_buffer_mutant == present_buffer && present_beat_mutant == present_beat);
      same_message_ends :
      assert (flit_taken_mutant == flit_taken && message_ends_mutant == message_ends);
    end
  end

`endif

endmodule
