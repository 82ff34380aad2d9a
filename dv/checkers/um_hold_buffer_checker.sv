// Assertions on the hold buffer: slot ownership, RAM port conflict, order, handshake, limits, loss
module um_hold_buffer_checker
  import um_pkg::*;
#(
    parameter int unsigned SEQ_BITS   = SEQ_WIDTH,
    parameter int unsigned HOLD_FLITS = HOLD_DEPTH,
    parameter int unsigned FLIT_BEATS = BEATS_PER_FLIT,
    parameter int unsigned ROW_BITS   = 8
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                write_valid,
    input logic                                write_first,
    input logic       [          SEQ_BITS-1:0] write_seq,
    input logic                                write_active,
    input logic       [          SEQ_BITS-1:0] write_active_seq,
    input logic       [          ROW_BITS-1:0] write_address,
    input logic                                read_enable,
    input logic       [          ROW_BITS-1:0] read_address,
    input logic       [        HOLD_FLITS-1:0] slot_valid,
    input logic                                release_active,
    input logic                                release_start,
    input logic       [          SEQ_BITS-1:0] release_seq,
    input logic                                drop_beyond_gap,
    input logic                                session_restart,
    input logic                                lose,
    input logic                                lost,
    input logic                                out_push,
    input logic                                push_first,
    input logic       [                   1:0] queue_read,
    input logic       [                   1:0] queue_write,
    input logic       [                   2:0] queue_count,
    input logic       [                   3:0] queue_first,
    input logic       [                   7:0] queue_sideband,
    input logic                                empty,
    input logic       [                   5:0] occupancy,
    input logic                                out_valid,
    input logic                                out_ready,
    input logic       [        BEAT_WIDTH-1:0] out_data,
    input logic                                out_first,
    input logic                                out_last,
    input logic       [RECORD_COUNT_WIDTH-1:0] out_record_count,
    input directory_t                          out_directory
);

  localparam int unsigned SLOT_BITS = $clog2(HOLD_FLITS);

  typedef logic [SLOT_BITS-1:0] slot_t;

  // Ghost: the number written into each slot, and the beat count of the output
  logic  [SEQ_BITS-1:0] slot_seq       [HOLD_FLITS];
  logic  [SEQ_BITS-1:0] write_offset;
  logic  [SEQ_BITS-1:0] out_beats;
  slot_t                write_slot;
  slot_t                release_slot;
  logic                 writes_release;

  assign write_slot = slot_t'(write_seq);
  assign release_slot = slot_t'(release_seq);
  assign write_offset = write_seq - release_seq;
  assign writes_release = write_seq == release_seq && (release_active || release_start);

  always_ff @(posedge clk) begin
    if (write_valid && write_first) slot_seq[write_slot] <= write_seq;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_beats <= '0;
    end else if (session_restart) begin
      // A flit that lost its tail in the RAM ends the stream in mid-flit
      out_beats <= '0;
    end else if (out_valid && out_ready) begin
      out_beats <= out_last ? '0 : out_beats + 1'b1;
    end
  end

  // Checks start after a reset of two cycles
  /* verilator lint_off UNUSEDSIGNAL */
  logic reset_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic checking;

  um_reset_seen u_reset_seen (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen),
      .checking(checking)
  );

  // The two RAM ports never meet on one row
  a_no_same_row :
  assert property (@(posedge clk) disable iff (!checking)
      write_valid && read_enable |-> write_address != read_address);

  // A slot is written only while free: not valid and not read by another release
  a_write_free_slot :
  assert property (@(posedge clk) disable iff (!checking)
      write_valid |-> !slot_valid[write_slot] &&
      !(release_active && release_slot == write_slot && !writes_release));
  a_write_window :
  assert property (@(posedge clk) disable iff (!checking)
      write_valid && write_first |-> write_offset < SEQ_BITS'(HOLD_FLITS));

  // Write framing
  a_write_first :
  assert property (@(posedge clk) disable iff (!checking)
      write_valid && write_first |-> !write_active);
  a_write_continues :
  assert property (@(posedge clk) disable iff (!checking)
      write_valid && !write_first |-> write_active && write_seq == write_active_seq);

  // In order: a stored flit starts its release only when it is the flit R
  a_release_in_order :
  assert property (@(posedge clk) disable iff (!checking)
      release_start && slot_valid[release_slot] |-> slot_seq[release_slot] == release_seq);
  a_release_steps :
  assert property (@(posedge clk) disable iff (!checking) !session_restart && !lose |=> release_seq == $past(
      release_seq
  ) || release_seq == $past(
      release_seq
  ) + 1'b1);

  // A lost beat stops the release and empties the slots until the session restarts
  a_lost_stops :
  assert property (@(posedge clk) disable iff (!checking)
      lost |-> !out_push && !read_enable && !release_start);
  a_lose_not_pushed :
  assert property (@(posedge clk) disable iff (!checking) lose |-> !out_push);
  a_lost_clears_slots :
  assert property (@(posedge clk) disable iff (!checking)
      lose && !session_restart |=> slot_valid == '0 && !release_active);
  a_lost_keeps_clear :
  assert property (@(posedge clk) disable iff (!checking) lost |-> slot_valid == '0 && !release_active);

  // A first beat never takes the sideband register of a first beat still queued. The head
  // leaving in the same cycle is read before the write.
  function automatic logic sideband_taken();
    logic taken;
    taken = 1'b0;
    for (int k = 0; k < 4; k++) begin
      logic [1:0] index;
      index = queue_read + 2'(k);
      if (k < 32'(queue_count) && queue_first[index] && !(k == 0 && out_valid && out_ready) &&
          queue_sideband[2*index+:2] == queue_sideband[2*queue_write+:2]) begin
        taken = 1'b1;
      end
    end
    return taken;
  endfunction

  a_sideband_free :
  assert property (@(posedge clk) disable iff (!checking)
      out_push && push_first |-> !sideband_taken());

  // Output beats come in whole flits
  a_out_framing :
  assert property (@(posedge clk) disable iff (!checking)
      out_valid |-> out_first == (out_beats == '0) &&
      out_last == (out_beats == SEQ_BITS'(FLIT_BEATS - 1)));

  // Output handshake
  a_out_stable :
  assert property (@(posedge clk) disable iff (!checking)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_first
  ) && $stable(
      out_last
  ));
  a_out_sideband_stable :
  assert property (@(posedge clk) disable iff (!checking)
      out_valid && !out_ready && out_first |=> $stable(
      out_record_count
  ) && $stable(
      out_directory
  ));

  // Limits and commands
  a_held_limit :
  assert property (@(posedge clk) disable iff (!checking) occupancy <= 6'(HOLD_FLITS));
  a_restart_when_empty :
  assert property (@(posedge clk) disable iff (!checking) session_restart |-> empty);
  a_drop_not_writing :
  assert property (@(posedge clk) disable iff (!checking)
      drop_beyond_gap |-> !write_active && !write_valid);

endmodule

bind um_hold_buffer um_hold_buffer_checker #(
    .SEQ_BITS  (SEQ_BITS),
    .HOLD_FLITS(HOLD_FLITS),
    .FLIT_BEATS(FLIT_BEATS),
    .ROW_BITS  (ROW_BITS)
) u_checker (
    .clk,
    .rst_n,
    .write_valid(hold.write_valid),
    .write_first(hold.write_first),
    .write_seq,
    .write_active,
    .write_active_seq,
    .write_address(u_store.write_address),
    .read_enable(u_store.read_enable),
    .read_address(u_store.read_address),
    .slot_valid,
    .release_active,
    .release_start,
    .release_seq(visible_release_seq),
    .drop_beyond_gap(hold.drop_beyond_gap),
    .session_restart(hold.session_restart),
    .lose,
    .lost,
    .out_push,
    .push_first(out_incoming.first),
    .queue_read(out_read),
    .queue_write(out_write),
    .queue_count(out_count),
    .queue_first({out_entry[3].first, out_entry[2].first, out_entry[1].first, out_entry[0].first}),
    .queue_sideband({
      2'(sideband_of(2'd3)), 2'(sideband_of(2'd2)), 2'(sideband_of(2'd1)), 2'(sideband_of(2'd0))
    }),
    .empty(hold.empty),
    .occupancy,
    .out_valid(release_out.valid),
    .out_ready(release_out.ready),
    .out_data(release_out.data),
    .out_first(release_out.first),
    .out_last(release_out.last),
    .out_record_count(release_out.record_count),
    .out_directory(release_out.directory)
);
