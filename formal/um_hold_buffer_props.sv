// Environment assumptions and end-to-end properties of the hold buffer
module um_hold_buffer_props
  import um_pkg::*;
#(
    parameter int unsigned SEQ_BITS = 4,
    parameter int unsigned HOLD_FLITS = 4,
    parameter int unsigned FLIT_BEATS = 2,
    // Data bits compared by the ghost. Every bit takes the same path, so a proof may compare
    // a few of them.
    parameter logic [BEAT_WIDTH-1:0] DATA_MASK = '1,
    parameter logic [RECORD_COUNT_WIDTH-1:0] COUNT_MASK = '1,
    parameter directory_t DIRECTORY_MASK = '1,
    // Property groups: slots, order and handshake, and the released contents
    parameter bit CHECK_CONTROL = 1'b1,
    parameter bit CHECK_DATA = 1'b1,
    localparam int unsigned SLOT_BITS = (HOLD_FLITS > 1) ? $clog2(HOLD_FLITS) : 1,
    localparam int unsigned BEAT_BITS = (FLIT_BEATS > 1) ? $clog2(FLIT_BEATS) : 1,
    localparam int unsigned ROW_BITS = (HOLD_FLITS * FLIT_BEATS > 1) ? $clog2(
        HOLD_FLITS * FLIT_BEATS
    ) : 1
) (
    input logic clk,
    input logic rst_n,

    // Receive checker
    input logic                                write_valid,
    input logic       [        BEAT_WIDTH-1:0] write_data,
    input logic                                write_first,
    input logic                                write_last,
    input logic       [          SEQ_BITS-1:0] write_seq,
    input logic       [RECORD_COUNT_WIDTH-1:0] write_record_count,
    input directory_t                          write_directory,
    input logic                                drop_beyond_gap,
    input logic                                session_restart,
    input logic       [          SEQ_BITS-1:0] release_seq,
    input logic       [        HOLD_FLITS-1:0] slot_valid,
    input logic                                empty,

    // Unpacker
    input logic                                out_valid,
    input logic                                out_ready,
    input logic       [        BEAT_WIDTH-1:0] out_data,
    input logic                                out_first,
    input logic                                out_last,
    input logic       [RECORD_COUNT_WIDTH-1:0] out_record_count,
    input directory_t                          out_directory,
    input logic       [                   5:0] occupancy,

    // Internal release state and RAM ports
    input logic                release_active,
    input logic                bypass,
    input logic                ram_write,
    input logic [ROW_BITS-1:0] ram_write_address,
    input logic                ram_read,
    input logic [ROW_BITS-1:0] ram_read_address,

    // Sequence number whose flit the data ghost follows, taken while in reset
    input logic [SEQ_BITS-1:0] track_choice
);

  localparam logic [BEAT_BITS-1:0] LAST_BEAT = BEAT_BITS'(FLIT_BEATS - 1);
  localparam logic [SEQ_BITS-1:0] DEPTH = SEQ_BITS'(HOLD_FLITS);
  localparam int unsigned RECORD_COUNT_LOW = 12;
  localparam int unsigned DIRECTORY_TOP_OFFSET = DIRECTORY_TOP_BYTE % BEAT_BYTES;

  typedef logic [SLOT_BITS-1:0] slot_t;

  function automatic slot_t slot_of(input logic [SEQ_BITS-1:0] seq);
    return slot_t'(seq);
  endfunction

  // Write framing as the receive checker produces it
  logic [BEAT_BITS-1:0] write_beat;
  logic                 write_open;
  logic [ SEQ_BITS-1:0] write_open_seq;
  logic [BEAT_BITS-1:0] write_index;

  assign write_index = write_first ? '0 : write_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_beat     <= '0;
      write_open     <= 1'b0;
      write_open_seq <= '0;
    end else if (write_valid) begin
      write_beat <= write_last ? '0 : write_index + 1'b1;
      write_open <= !write_last;
      if (write_first) begin
        write_open_seq <= write_seq;
      end
    end
  end

  // Previous cycle
  logic                                prior_valid;
  logic       [          SEQ_BITS-1:0] prior_release;
  logic                                prior_restart;
  logic                                prior_hold;
  logic       [        BEAT_WIDTH-1:0] prior_data;
  logic                                prior_first;
  logic                                prior_last;
  logic       [RECORD_COUNT_WIDTH-1:0] prior_record_count;
  directory_t                          prior_directory;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prior_valid   <= 1'b0;
      prior_release <= '0;
      prior_restart <= 1'b0;
      prior_hold    <= 1'b0;
    end else begin
      prior_valid   <= 1'b1;
      prior_release <= release_seq;
      prior_restart <= session_restart;
      prior_hold    <= out_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) begin
    prior_data <= out_data & DATA_MASK;
    prior_first <= out_first;
    prior_last <= out_last;
    prior_record_count <= out_record_count & COUNT_MASK;
    prior_directory <= out_directory & DIRECTORY_MASK;
  end

  // Numbers the receive checker has written and that are not yet released or dropped. The
  // flit at R stays present until R moves past it.
  logic [HOLD_FLITS-1:0] present_kept;
  logic [HOLD_FLITS-1:0] present;
  logic [HOLD_FLITS-1:0] survives;

  always_comb begin
    present = present_kept;
    if (prior_valid && release_seq != prior_release) begin
      present[slot_of(prior_release)] = 1'b0;
    end
  end

  always_comb begin
    logic run;
    run = 1'b1;
    survives = '0;
    for (int offset = 0; offset < HOLD_FLITS; offset++) begin
      run = run && present[slot_of(release_seq+SEQ_BITS'(offset))];
      survives[slot_of(release_seq+SEQ_BITS'(offset))] = run;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || session_restart) begin
      present_kept <= '0;
    end else begin
      present_kept <= drop_beyond_gap ? present & survives : present;
      if (write_valid && write_first) begin
        present_kept[slot_of(write_seq)] <= 1'b1;
      end
    end
  end

  // Data ghost of one number, kept from its first beat until it leaves the output
  logic       [          SEQ_BITS-1:0] track_seq;
  logic                                track_live;
  logic       [           BEAT_BITS:0] track_beats;
  logic       [        BEAT_WIDTH-1:0] track_data         [FLIT_BEATS];
  logic       [RECORD_COUNT_WIDTH-1:0] track_record_count;
  directory_t                          track_directory;
  logic                                track_writing;
  logic                                track_dropped;
  logic                                track_complete;

  // Output flits counted from R's reset value
  logic       [          SEQ_BITS-1:0] out_seq;
  logic       [         BEAT_BITS-1:0] out_beat;
  logic                                out_take;
  logic                                out_tracked;

  assign out_take = out_valid && out_ready;
  assign out_tracked = out_valid && out_seq == track_seq;
  assign track_writing = write_valid && (write_first ? write_seq == track_seq
                                                     : write_open && write_open_seq == track_seq);
  assign track_complete = track_beats == (BEAT_BITS + 1)'(FLIT_BEATS);
  assign track_dropped = drop_beyond_gap && present[slot_of(
      track_seq
  )] && (track_seq - release_seq) < DEPTH && !survives[slot_of(
      track_seq
  )];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_seq  <= '0;
      out_beat <= '0;
    end else begin
      if (out_take) begin
        out_beat <= out_last ? '0 : out_beat + 1'b1;
        if (out_last) begin
          out_seq <= out_seq + 1'b1;
        end
      end
      if (session_restart) begin
        out_seq <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_seq   <= track_choice;
      track_live  <= 1'b0;
      track_beats <= '0;
    end else begin
      if (track_writing) begin
        track_live  <= 1'b1;
        track_beats <= write_first ? (BEAT_BITS + 1)'(1) : track_beats + 1'b1;
      end
      if (out_tracked && out_take && out_last) begin
        track_live <= 1'b0;
      end
      if (track_dropped || session_restart) begin
        track_live <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (track_writing) begin
      track_data[write_index] <= write_data;
      if (write_first) begin
        track_record_count <= write_record_count;
        track_directory    <= write_directory;
      end
    end
  end

  // Combined conditions, shared by the proof and the simulation twins
  logic data_matches;
  logic sideband_matches;
  logic release_step_allowed;
  logic output_stable;

  assign data_matches = ((out_data ^ track_data[out_beat]) & DATA_MASK) == '0
      && 32'(out_beat) < 32'(track_beats);
  assign sideband_matches = !out_first
      || (((out_record_count ^ track_record_count) & COUNT_MASK) == '0
      && ((out_directory ^ track_directory) & DIRECTORY_MASK) == '0);
  assign release_step_allowed = prior_restart ? release_seq == '0
      : (release_seq == prior_release || release_seq == prior_release + 1'b1);

  // The receive checker's sideband is the flit's own bytes: the count in header bits 15:12 and
  // the directory in the last beat
  directory_t written_directory;
  logic       count_in_header;
  logic       directory_in_last_beat;

  always_comb begin
    for (int record = 0; record < MAX_RECORDS; record++) begin
      written_directory[record] = write_data[8*(DIRECTORY_TOP_OFFSET-record)+:8];
    end
  end

  assign count_in_header = !(write_valid && write_first)
      || write_record_count == write_data[RECORD_COUNT_LOW+:RECORD_COUNT_WIDTH];
  assign directory_in_last_beat = !(track_writing && write_last)
      || written_directory == (write_first ? write_directory : track_directory);

  assign output_stable = out_valid && (out_data & DATA_MASK) == prior_data
      && out_first == prior_first && out_last == prior_last
      && (!out_first || ((out_record_count & COUNT_MASK) == prior_record_count
      && (out_directory & DIRECTORY_MASK) == prior_directory));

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

  // Receive checker contract
  env_write_flags_qualified :
  assume property (@(posedge clk) !rst_n || write_valid || !(write_first || write_last));

  env_write_framing :
  assume property (@(posedge clk)
      !rst_n || !write_valid
      || (write_first == !write_open && write_last == (write_index == LAST_BEAT)));

  env_write_number_held :
  assume property (@(posedge clk)
      !rst_n || !write_valid || write_first || write_seq == write_open_seq);

  env_write_inside_hold_window :
  assume property (@(posedge clk)
      !rst_n || !(write_valid && write_first) || (write_seq - release_seq) < DEPTH);

  env_write_new_number :
  assume property (@(posedge clk) !rst_n || !(write_valid && write_first) || !present[slot_of(
      write_seq
  )]);

  env_drop_not_writing :
  assume property (@(posedge clk) !rst_n || !drop_beyond_gap || !(write_open || write_valid));

  env_restart_when_empty :
  assume property (@(posedge clk) !rst_n || !session_restart || (empty && !write_valid));

  env_count_in_header :
  assume property (@(posedge clk) !rst_n || count_in_header);

  env_directory_in_last_beat :
  assume property (@(posedge clk) !rst_n || directory_in_last_beat);

  if (CHECK_CONTROL) begin : g_control
    // Order, loss and duplication
    release_steps_by_one :
    assert property (@(posedge clk) !rst_n || !prior_valid || release_step_allowed);

    held_flit_kept :
    assert property (@(posedge clk) !rst_n || !(present[slot_of(
        track_seq
    )] && track_live && track_complete) || (track_seq - release_seq) >= DEPTH ||
        track_seq == release_seq || slot_valid[slot_of(
        track_seq
    )]);

    // Slots and RAM
    held_at_most_depth :
    assert property (@(posedge clk) !rst_n || occupancy <= 6'(HOLD_FLITS));

    write_to_free_slot :
    assert property (@(posedge clk) !rst_n || !write_valid || !slot_valid[slot_of(write_seq)]);

    write_not_under_release :
    assert property (@(posedge clk) !rst_n || !(write_valid && release_active && slot_of(
        write_seq
    ) == slot_of(
        release_seq
    )) || write_seq == release_seq);

    ram_ports_apart :
    assert property (@(posedge clk)
        !rst_n || !(ram_write && ram_read && ram_write_address == ram_read_address));

    bypass_only_for_release :
    assert property (@(posedge clk) !rst_n || !bypass || (write_valid && write_seq == release_seq));

    // Output handshake
    output_held_until_taken :
    assert property (@(posedge clk) !rst_n || !prior_valid || !prior_hold || output_stable);

    output_framing :
    assert property (@(posedge clk)
        !rst_n || !out_valid
        || (out_first == (out_beat == '0) && out_last == (out_beat == LAST_BEAT)));
  end

  if (CHECK_DATA) begin : g_data
    release_only_written :
    assert property (@(posedge clk) !rst_n || !out_tracked || track_live);

    release_data_as_written :
    assert property (@(posedge clk) !rst_n || !out_tracked || data_matches);

    release_sideband_as_written :
    assert property (@(posedge clk) !rst_n || !out_tracked || sideband_matches);
  end

  // Reachability of the checks, so that the assumptions cannot make them vacuous
  cover_tracked_released :
  cover property (@(posedge clk) rst_n && out_tracked && out_take && out_last);

  cover_tracked_dropped :
  cover property (@(posedge clk) rst_n && track_dropped);

  cover_drop_keeps_contiguous :
  cover property (@(posedge clk) rst_n && drop_beyond_gap && present[slot_of(
      track_seq
  )] && !track_dropped && track_seq != release_seq);

  cover_restart :
  cover property (@(posedge clk) rst_n && session_restart && prior_release != '0);

  cover_held_full :
  cover property (@(posedge clk) rst_n && occupancy == 6'(HOLD_FLITS));

`else

  // Twins start with the first reset
  // The proof needs no such flag, because formal_started already holds rst_n low in the first
  // step and k-induction would see the flag as one more free register.
  // reset_seen starts from its declared zero, which --x-initial unique leaves alone, because
  // the simulator can clock the design at time zero before the testbench drives rst_n.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen;

  // A run without a reset has checked nothing
  final begin
    if (!reset_seen) begin
      $error("no reset seen, so no check ran");
    end
  end

  // Simulation twins. The assumptions are checked as assertions on the testbench.
  env_write_flags_qualified :
  assert property (@(posedge clk) disable iff (!checking) write_first || write_last |-> write_valid);

  env_write_framing :
  assert property (@(posedge clk) disable iff (!checking)
      write_valid |-> write_first == !write_open && write_last == (write_index == LAST_BEAT));

  env_write_number_held :
  assert property (@(posedge clk) disable iff (!checking)
      write_valid && !write_first |-> write_seq == write_open_seq);

  env_write_inside_hold_window :
  assert property (@(posedge clk) disable iff (!checking)
      write_valid && write_first |-> (write_seq - release_seq) < DEPTH);

  env_write_new_number :
  assert property (@(posedge clk) disable iff (!checking)
      write_valid && write_first |-> !present[slot_of(
      write_seq
  )]);

  env_drop_not_writing :
  assert property (@(posedge clk) disable iff (!checking)
      drop_beyond_gap |-> !write_open && !write_valid);

  env_restart_when_empty :
  assert property (@(posedge clk) disable iff (!checking) session_restart |-> empty && !write_valid);

  env_count_in_header :
  assert property (@(posedge clk) disable iff (!checking) count_in_header);

  env_directory_in_last_beat :
  assert property (@(posedge clk) disable iff (!checking) directory_in_last_beat);

  if (CHECK_CONTROL) begin : g_control
    release_steps_by_one :
    assert property (@(posedge clk) disable iff (!checking) !session_restart |=> release_seq == $past(
        release_seq
    ) || release_seq == $past(
        release_seq
    ) + 1'b1);

    held_flit_kept :
    assert property (@(posedge clk) disable iff (!checking) present[slot_of(
        track_seq
    )] && track_live && track_complete && (track_seq - release_seq) < DEPTH &&
        track_seq != release_seq |-> slot_valid[slot_of(
        track_seq
    )]);

    held_at_most_depth :
    assert property (@(posedge clk) disable iff (!checking) occupancy <= 6'(HOLD_FLITS));

    write_to_free_slot :
    assert property (@(posedge clk) disable iff (!checking) write_valid |-> !slot_valid[slot_of(
        write_seq
    )]);

    write_not_under_release :
    assert property (@(posedge clk) disable iff (!checking) write_valid && release_active && slot_of(
        write_seq
    ) == slot_of(
        release_seq
    ) |-> write_seq == release_seq);

    ram_ports_apart :
    assert property (@(posedge clk) disable iff (!checking)
        ram_write && ram_read |-> ram_write_address != ram_read_address);

    bypass_only_for_release :
    assert property (@(posedge clk) disable iff (!checking)
        bypass |-> write_valid && write_seq == release_seq);

    output_held_until_taken :
    assert property (@(posedge clk) disable iff (!checking)
        out_valid && !out_ready |=> out_valid && $stable(
        {out_data, out_first, out_last}
    ) && (!out_first || $stable(
        {out_record_count, out_directory}
    )));

    output_framing :
    assert property (@(posedge clk) disable iff (!checking)
        out_valid |-> out_first == (out_beat == '0) && out_last == (out_beat == LAST_BEAT));
  end

  if (CHECK_DATA) begin : g_data
    release_only_written :
    assert property (@(posedge clk) disable iff (!checking) out_tracked |-> track_live);

    release_data_as_written :
    assert property (@(posedge clk) disable iff (!checking) out_tracked |-> data_matches);

    release_sideband_as_written :
    assert property (@(posedge clk) disable iff (!checking) out_tracked |-> sideband_matches);
  end

`endif

endmodule
