// Assertions bound into the message packer
module um_msg_packer_checker
  import um_pkg::*;
  import um_packer_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     session_end,
    input logic       [       NUM_CLASSES-1:0]                      s_tvalid,
    input logic       [       NUM_CLASSES-1:0]                      s_tready,
    input logic       [       NUM_CLASSES-1:0]                      row_consume,
    input logic       [       NUM_CLASSES-1:0][1:0]                 entry_valid,
    input beat_info_t [       NUM_CLASSES-1:0][1:0]                 entry_info,
    input logic       [       NUM_CLASSES-1:0][1:0][BEAT_WIDTH-1:0] entry_data,
    input logic       [       NUM_CLASSES-1:0][1:0]                 pop_count,
    input plan_t                                                    plan,
    input logic       [RECORD_COUNT_WIDTH-1:0]                      records_now,
    input logic       [                   2:0]                      records_added,
    input logic                                                     flit_valid,
    input logic                                                     flit_ready,
    input logic       [        BEAT_WIDTH-1:0]                      flit_data,
    input logic                                                     flit_last
);

  logic                        mid_flit_q;
  logic [BEAT_INDEX_WIDTH-1:0] beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n || session_end) begin
      mid_flit_q <= 1'b0;
      beat_q     <= '0;
    end else if (flit_valid && flit_ready) begin
      mid_flit_q <= ~flit_last;
      beat_q     <= beat_q + 1'b1;
    end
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

  // Source hold is judged at the ports, by um_link_checker
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    skid_head_stable :
    assert property (@(posedge clk) disable iff (!checking || session_end)
        entry_valid[c][0] && pop_count[c] == 2'd0 |=> entry_valid[c][0]
        && $stable(
        entry_info[c][0]
    ) && $stable(
        entry_data[c][0]
    ))
    else $error("class %0d skid head changed without a pop", c);

    skid_order :
    assert property (@(posedge clk) disable iff (!checking) entry_valid[c][1] |-> entry_valid[c][0])
    else $error("class %0d skid entry 1 valid without entry 0", c);

    pop_valid_only :
    assert property (@(posedge clk) disable iff (!checking)
        pop_count[c] <= 2'(entry_valid[c][0]) + 2'(entry_valid[c][1]))
    else $error("class %0d popped an empty skid entry", c);

    // A beat is checked in the cycle after it is taken and its row reported in the one after
    consume_with_beat :
    assert property (@(posedge clk) disable iff (!checking) row_consume[c] |-> $past(
        s_tvalid[c] && s_tready[c], 2
    ))
    else $error("class %0d consumed a row without an accepted beat", c);

    ready_in_reset :
    assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !s_tready[c])
    else $error("class %0d ready in reset", c);
  end

  // Flit handshake
  flit_held :
  assert property (@(posedge clk) disable iff (!checking || session_end)
      flit_valid && !flit_ready |=> flit_valid && $stable(
      flit_data
  ) && $stable(
      flit_last
  ))
  else $error("flit beat changed before it was taken");

  flit_whole :
  assert property (@(posedge clk) disable iff (!checking || session_end) mid_flit_q |-> flit_valid)
  else $error("flit valid dropped before beat 7");

  flit_last_position :
  assert property (@(posedge clk) disable iff (!checking)
      flit_valid |-> flit_last == (beat_q == BEAT_INDEX_WIDTH'(BEATS_PER_FLIT - 1)))
  else $error("flit last is not on beat 7");

  header_zero_fields :
  assert property (@(posedge clk) disable iff (!checking)
      flit_valid && beat_q == '0 |-> flit_data[11:0] == '0 && flit_data[47:16] == '0)
  else $error("flit header carries a sequence number, type or link control");

  // Records
  record_limit :
  assert property (@(posedge clk) disable iff (!checking)
      plan.valid |-> 5'(records_now) + 5'(records_added) <= 5'(MAX_RECORDS))
  else $error("flit grows past %0d records", MAX_RECORDS);

  data_inside_area :
  assert property (@(posedge clk) disable iff (!checking)
      plan.valid && plan.close |-> 7'(plan.close_data_end) <= area_end(
      6'(plan.close_records)
  ))
  else $error("flit data runs into its directory");

  write_inside_area :
  assert property (@(posedge clk) disable iff (!checking)
      plan.valid |-> 7'(plan.write_start) + 7'(plan.write_dwords) <= 7'(PAYLOAD_DWORDS))
  else $error("dwords written past the payload");

endmodule

bind um_msg_packer um_msg_packer_checker u_um_msg_packer_checker (
    .clk,
    .rst_n,
    .session_end  (link.session_end),
    .s_tvalid     (ingress.tvalid),
    .s_tready     (ingress.tready),
    .row_consume  (credit.row_consume),
    .entry_valid,
    .entry_info,
    .entry_data,
    .pop_count,
    .plan,
    .records_now  (u_arbiter.records_q),
    .records_added(u_arbiter.record_count),
    .flit_valid   (flit_out.valid),
    .flit_ready   (flit_out.ready),
    .flit_data    (flit_out.data),
    .flit_last    (flit_out.last)
);
