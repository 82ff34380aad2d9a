// Proof top of the crossing FIFO with both clocks free and the flush reduced to the order of zeroes
module um_async_fifo_formal #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 4,
    // The port side writes (ingress) or reads (egress)
    parameter bit PORT_WRITES = 1'b1,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH) + 1
) (
    // The flops on this clock become flops of the proof's own step (formalff -clk2ff in the
    // script), so the ghost state below sees every step
    input logic formal_clk,

    input logic             write_clk,
    input logic             write_zero,
    input logic             write_enable,
    input logic [WIDTH-1:0] write_data,
    input logic             read_clk,
    input logic             read_zero,
    input logic             read_enable,

    // A core reset, on the core side's clock
    input logic flush_request,
    // Write that the data ghost follows
    input logic track_choice
);

  typedef enum logic [2:0] {
    POWER_ON,
    RUN,
    DRAIN,
    PORT_ZEROED,
    CORE_ZEROED
  } flush_state_t;

  // Edges of the core clock, or of the port clock, after a pointer change that the other side
  // has seen settle
  localparam logic [1:0] SETTLED = 2'd3;

  logic                   write_full;
  logic [COUNT_WIDTH-1:0] write_free;
  logic                   read_empty;
  logic [      WIDTH-1:0] read_data;

  um_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .write_clk,
      .write_zero,
      .write_enable,
      .write_data,
      .write_full,
      .write_free,
      .read_clk,
      .read_zero,
      .read_enable,
      .read_empty,
      .read_data
  );

  // Previous step
  logic                   first_step = 1'b1;
  logic                   write_clk_past;
  logic                   read_clk_past;
  logic                   write_zero_past;
  logic                   write_enable_past;
  logic [      WIDTH-1:0] write_data_past;
  logic                   read_zero_past;
  logic                   read_enable_past;
  logic [      WIDTH-1:0] read_data_past;
  logic [COUNT_WIDTH-1:0] write_free_past;
  logic                   flush_request_past;

  always_ff @(posedge formal_clk) begin
    first_step         <= 1'b0;
    write_clk_past     <= write_clk;
    read_clk_past      <= read_clk;
    write_zero_past    <= write_zero;
    write_enable_past  <= write_enable;
    write_data_past    <= write_data;
    read_zero_past     <= read_zero;
    read_enable_past   <= read_enable;
    read_data_past     <= read_data;
    write_free_past    <= write_free;
    flush_request_past <= flush_request;
  end

  // Events of this step
  // A flop takes its input from the step before its clock's rising edge.
  logic write_edge;
  logic read_edge;
  logic write_move;
  logic write_zeroed;
  logic read_move;
  logic read_zeroed;
  logic port_edge;
  logic core_edge;
  logic port_move;
  logic port_zeroed;
  logic core_move;
  logic core_zeroed;
  logic core_request;
  logic port_enable;
  logic port_zero;
  logic core_enable;
  logic core_zero;

  assign write_edge = write_clk && !write_clk_past && !first_step;
  assign read_edge = read_clk && !read_clk_past && !first_step;
  assign write_move = write_edge && write_enable_past && !write_zero_past;
  assign write_zeroed = write_edge && write_zero_past;
  assign read_move = read_edge && read_enable_past && !read_zero_past;
  assign read_zeroed = read_edge && read_zero_past;

  assign port_edge = PORT_WRITES ? write_edge : read_edge;
  assign core_edge = PORT_WRITES ? read_edge : write_edge;
  assign port_move = PORT_WRITES ? write_move : read_move;
  assign port_zeroed = PORT_WRITES ? write_zeroed : read_zeroed;
  assign core_move = PORT_WRITES ? read_move : write_move;
  assign core_zeroed = PORT_WRITES ? read_zeroed : write_zeroed;
  assign core_request = core_edge && flush_request_past;
  assign port_enable = PORT_WRITES ? write_enable : read_enable;
  assign port_zero = PORT_WRITES ? write_zero : read_zero;
  assign core_enable = PORT_WRITES ? read_enable : write_enable;
  assign core_zero = PORT_WRITES ? read_zero : write_zero;

  // First edges
  // A side's first edge loads every pointer copy with their vote, which changes the copies but
  // not the vote.
  logic write_ticked = 1'b0;
  logic write_ticked_now;
  logic read_ticked = 1'b0;
  logic read_ticked_now;
  logic port_first_edge;
  logic core_first_edge;

  assign write_ticked_now = write_ticked || write_edge;
  assign read_ticked_now  = read_ticked || read_edge;

  always_ff @(posedge formal_clk) begin
    write_ticked <= write_ticked_now;
    read_ticked  <= read_ticked_now;
  end

  logic port_ticked;
  logic core_ticked;

  assign port_ticked = PORT_WRITES ? write_ticked_now : read_ticked_now;
  assign core_ticked = PORT_WRITES ? read_ticked_now : write_ticked_now;
  assign port_first_edge = PORT_WRITES ? write_edge && !write_ticked : read_edge && !read_ticked;
  assign core_first_edge = PORT_WRITES ? read_edge && !read_ticked : write_edge && !write_ticked;

  // Flush order
  // At power-on a flush is pending and neither side moves. A flush starts with a core reset,
  // which stops the core side at once. The port side may go on until it first zeroes. The core
  // side's zero that ends the flush comes once its clock has had three edges since the port's
  // pointer last changed, which the flush's phases guarantee and which settles every
  // synchronizer of that pointer. The port side runs again after three edges of its own clock
  // since the core's zero, and the core side moves only after that. The core side may also zero
  // earlier, at any time outside a run and its drain, as power-on values of the phases can make
  // it do. Such a zero ends nothing.
  flush_state_t       flush_state = POWER_ON;
  flush_state_t       flush_state_now;
  logic         [1:0] core_edges = 2'd0;
  logic         [1:0] core_edges_now;
  logic         [1:0] port_edges = 2'd0;
  logic         [1:0] port_edges_now;
  logic               port_first_zero;
  logic               port_change;
  logic               port_resumes;
  logic               core_final_zero;

  // The first zero of a flush drops the contents, and later ones find the pointer at zero
  assign port_first_zero = port_zeroed && (flush_state == DRAIN || flush_state == POWER_ON);
  assign port_change = port_move || port_first_zero || port_first_edge;
  assign port_resumes = flush_state == CORE_ZEROED && port_edge && port_edges_now == SETTLED;
  assign core_final_zero = core_zeroed && core_edges == SETTLED
      && (flush_state == PORT_ZEROED || flush_state == CORE_ZEROED);

  always_comb begin
    core_edges_now = core_edges;
    if (port_change) begin
      core_edges_now = 2'd0;
    end else if (core_edge && core_edges != SETTLED) begin
      core_edges_now = core_edges + 2'd1;
    end
    port_edges_now = port_edges;
    if (core_zeroed || core_move || core_first_edge) begin
      port_edges_now = 2'd0;
    end else if (port_edge && port_edges != SETTLED) begin
      port_edges_now = port_edges + 2'd1;
    end
  end

  always_comb begin
    flush_state_now = flush_state;
    case (flush_state)
      RUN: begin
        if (core_request) begin
          flush_state_now = DRAIN;
        end
      end
      POWER_ON, DRAIN: begin
        if (port_zeroed) begin
          flush_state_now = PORT_ZEROED;
        end
      end
      PORT_ZEROED: begin
        if (core_final_zero && !core_request) begin
          flush_state_now = CORE_ZEROED;
        end
      end
      // A port side that has not yet seen the core's pointer settle has not run, and it zeroes
      // again when a new flush starts
      CORE_ZEROED: begin
        if (core_request) begin
          flush_state_now = port_resumes ? DRAIN : PORT_ZEROED;
        end else if (port_resumes) begin
          flush_state_now = RUN;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge formal_clk) begin
    flush_state <= flush_state_now;
    core_edges  <= core_edges_now;
    port_edges  <= port_edges_now;
  end

  // Environment
  // Inputs change only at an edge of their own clock, as flop outputs would. No side writes a full
  // FIFO, reads an empty one or moves while it zeroes. The rest is the flush order above. Both
  // clocks start low, and each may stop or run at any rate.
  always_comb begin
    if (first_step) begin
      assume (!write_clk && !read_clk);
    end
    if (!write_edge && !first_step) begin
      assume (write_zero == write_zero_past);
      assume (write_enable == write_enable_past);
      assume (write_data == write_data_past);
    end
    if (!read_edge && !first_step) begin
      assume (read_zero == read_zero_past);
      assume (read_enable == read_enable_past);
    end
    if (!core_edge && !first_step) begin
      assume (flush_request == flush_request_past);
    end
    assume (!(write_enable && (write_full || write_zero)));
    assume (!(read_enable && (read_empty || read_zero)));
    assume (!core_enable || flush_state_now == RUN);
    assume (!port_enable || flush_state_now == RUN || flush_state_now == DRAIN);
    assume (!port_zero || flush_state_now != RUN);
    assume (!core_zero || (flush_state_now != RUN && flush_state_now != DRAIN));
  end

  // True occupancy
  // It is known from the core side's zero that ends a flush until the port side next zeroes.
  logic                 known = 1'b0;
  logic                 known_now;
  logic [COUNT_WIDTH:0] occupancy = '0;
  logic [COUNT_WIDTH:0] occupancy_now;

  always_comb begin
    known_now = known;
    occupancy_now = occupancy + (COUNT_WIDTH + 1)'(write_move) - (COUNT_WIDTH + 1)'(read_move);
    if (core_final_zero) begin
      known_now = 1'b1;
      occupancy_now = '0;
    end else if (port_first_zero) begin
      known_now = 1'b0;
    end
  end

  always_ff @(posedge formal_clk) begin
    known     <= known_now;
    occupancy <= occupancy_now;
  end

  // Data ghost
  // One write is followed, with the number of entries ahead of it, until it is read or dropped.
  logic                 tracking = 1'b0;
  logic                 tracking_now;
  logic [COUNT_WIDTH:0] ahead = '0;
  logic [COUNT_WIDTH:0] ahead_now;
  logic [    WIDTH-1:0] tracked_data = '0;
  logic [    WIDTH-1:0] tracked_data_now;

  always_comb begin
    tracking_now = tracking;
    ahead_now = ahead;
    tracked_data_now = tracked_data;
    if (core_zeroed || port_first_zero) begin
      tracking_now = 1'b0;
    end else begin
      if (tracking && read_move) begin
        if (ahead == '0) begin
          tracking_now = 1'b0;
        end else begin
          ahead_now = ahead - 1'b1;
        end
      end
      if (!tracking && known && write_move && track_choice) begin
        tracking_now = 1'b1;
        ahead_now = occupancy - (COUNT_WIDTH + 1)'(read_move);
        tracked_data_now = write_data_past;
      end
    end
  end

  always_ff @(posedge formal_clk) begin
    tracking     <= tracking_now;
    ahead        <= ahead_now;
    tracked_data <= tracked_data_now;
  end

  // Lemmas
  // They make the properties inductive. The FIFO's own state is read by hierarchical names.
  typedef logic [COUNT_WIDTH-1:0] pointer_t;

  function automatic pointer_t to_binary(input pointer_t gray);
    pointer_t binary;
    for (int bit_index = 0; bit_index < COUNT_WIDTH; bit_index++) begin
      binary[bit_index] = ^(gray >> bit_index);
    end
    return binary;
  endfunction

  pointer_t write_copy   [3];
  pointer_t read_copy    [3];
  pointer_t write_first  [3];
  pointer_t write_second [3];
  logic     write_held   [3];
  pointer_t read_first   [3];
  pointer_t read_second  [3];
  logic     read_held    [3];
  pointer_t write_binary;
  pointer_t read_binary;

  for (genvar copy = 0; copy < 3; copy++) begin : g_copy
    assign write_copy[copy] = u_dut.write_copy[copy];
    assign read_copy[copy] = u_dut.read_copy[copy];
    assign write_first[copy] = u_dut.g_copy[copy].u_write_sync.first_stage;
    assign write_second[copy] = u_dut.g_copy[copy].u_write_sync.sync_out;
    assign write_held[copy] = u_dut.g_copy[copy].u_write_sync.g_gray_coded.value_held;
    assign read_first[copy] = u_dut.g_copy[copy].u_read_sync.first_stage;
    assign read_second[copy] = u_dut.g_copy[copy].u_read_sync.sync_out;
    assign read_held[copy] = u_dut.g_copy[copy].u_read_sync.g_gray_coded.value_held;
  end

  assign write_binary = to_binary(u_dut.write_gray);
  assign read_binary  = to_binary(u_dut.read_gray);

  // Views that hold values of the pointer since its last zero
  // The views of the port's pointer on the core side are good from the core's zero, which waits
  // for them to settle, and those of the core's pointer on the port side from the port's resume.
  logic port_views_good = 1'b0;
  logic port_views_good_now;
  logic core_views_good = 1'b0;
  logic core_views_good_now;
  logic write_views_good;
  logic read_views_good;

  assign port_views_good_now = (port_views_good && !port_first_zero) || core_final_zero;
  assign core_views_good_now = (core_views_good && !core_zeroed && !port_first_zero)
      || port_resumes;
  assign write_views_good = PORT_WRITES ? port_views_good_now : core_views_good_now;
  assign read_views_good = PORT_WRITES ? core_views_good_now : port_views_good_now;

  always_ff @(posedge formal_clk) begin
    port_views_good <= port_views_good_now;
    core_views_good <= core_views_good_now;
  end

  // Distances behind the write pointer, and behind the read pointer
  // They are taken modulo the pointer range and then compared as whole numbers.
  function automatic int unsigned behind(input pointer_t ahead_binary, input pointer_t gray);
    pointer_t distance;
    distance = ahead_binary - to_binary(gray);
    return int'(distance);
  endfunction

  int unsigned pointer_occupancy;
  int unsigned write_seen_behind;
  int unsigned read_seen_behind;

  assign pointer_occupancy = behind(write_binary, u_dut.read_gray);
  assign write_seen_behind = behind(write_binary, u_dut.write_seen_gray);
  assign read_seen_behind  = behind(read_binary, u_dut.read_seen_gray);

  pointer_t port_pointer;
  pointer_t core_pointer;
  pointer_t port_first   [3];
  pointer_t port_second  [3];
  logic     port_held    [3];
  pointer_t core_first   [3];
  pointer_t core_second  [3];
  logic     core_held    [3];

  assign port_pointer = PORT_WRITES ? u_dut.write_gray : u_dut.read_gray;
  assign core_pointer = PORT_WRITES ? u_dut.read_gray : u_dut.write_gray;

  for (genvar copy = 0; copy < 3; copy++) begin : g_role
    assign port_first[copy]  = PORT_WRITES ? write_first[copy] : read_first[copy];
    assign port_second[copy] = PORT_WRITES ? write_second[copy] : read_second[copy];
    assign port_held[copy]   = PORT_WRITES ? write_held[copy] : read_held[copy];
    assign core_first[copy]  = PORT_WRITES ? read_first[copy] : write_first[copy];
    assign core_second[copy] = PORT_WRITES ? read_second[copy] : write_second[copy];
    assign core_held[copy]   = PORT_WRITES ? read_held[copy] : write_held[copy];
  end

  always_comb begin
    // The first step is the initial one
    if (first_step) begin
      l_initial_state :
      assert (flush_state == POWER_ON && !known && !tracking && !write_ticked && !read_ticked);
      l_initial_counts :
      assert (core_edges == 2'd0 && port_edges == 2'd0 && !port_views_good && !core_views_good);
    end
    if (!first_step) begin
      // Each side's copies agree from its first edge
      if (write_ticked_now) begin
        l_write_copies_agree :
        assert (write_copy[0] == write_copy[1] && write_copy[1] == write_copy[2]);
      end
      if (read_ticked_now) begin
        l_read_copies_agree : assert (read_copy[0] == read_copy[1] && read_copy[1] == read_copy[2]);
      end

      // Ghost states that go together
      l_state_known : assert (flush_state_now <= CORE_ZEROED);
      l_known_views : assert (known_now == port_views_good_now);
      if (flush_state_now == RUN || flush_state_now == DRAIN) begin
        l_running_views : assert (known_now && core_views_good_now);
      end else begin
        l_stopped_views : assert (!core_views_good_now && !tracking_now);
      end
      if (flush_state_now == POWER_ON) begin
        l_power_on_unknown : assert (!known_now);
      end else begin
        l_port_ticked : assert (port_ticked);
      end
      if (known_now) begin
        l_core_ticked : assert (core_ticked);
      end
      if (flush_state_now == CORE_ZEROED) begin
        l_core_zeroed : assert (known_now && occupancy_now == '0 && core_pointer == '0);
      end
      if (flush_state_now == PORT_ZEROED || flush_state_now == CORE_ZEROED) begin
        l_port_zeroed : assert (port_pointer == '0);
        if (known_now) begin
          l_zeroed_empty : assert (occupancy_now == '0 && core_pointer == '0);
        end
      end

      // Pointers against the ghost
      if (known_now) begin
        l_occupancy : assert (int'(occupancy_now) == pointer_occupancy);
        l_occupancy_range : assert (pointer_occupancy <= DEPTH);
      end
      if (known_now && write_views_good) begin
        l_write_view_range : assert (write_seen_behind <= pointer_occupancy);
      end
      if (known_now && read_views_good) begin
        l_read_view_room : assert (read_seen_behind + pointer_occupancy <= DEPTH);
      end
      if (tracking_now) begin
        l_tracked_known : assert (known_now);
        l_tracked_ahead : assert (ahead_now < occupancy_now);
      end
    end
  end

  for (genvar copy = 0; copy < 3; copy++) begin : g_lemma
    always_comb begin
      if (!first_step) begin
        // Settling after the other side's last change
        if (port_ticked && core_edges_now != 2'd0) begin
          l_port_first_settling : assert (port_first[copy] == port_pointer || port_held[copy]);
        end
        if (port_ticked && core_edges_now >= 2'd2) begin
          l_port_first_settled : assert (port_first[copy] == port_pointer);
        end
        if (port_ticked && core_edges_now == SETTLED) begin
          l_port_second_settled : assert (port_second[copy] == port_pointer);
        end
        if (core_ticked && port_edges_now != 2'd0) begin
          l_core_first_settling : assert (core_first[copy] == core_pointer || core_held[copy]);
        end
        if (core_ticked && port_edges_now >= 2'd2) begin
          l_core_first_settled : assert (core_first[copy] == core_pointer);
        end
        if (core_ticked && port_edges_now == SETTLED) begin
          l_core_second_settled : assert (core_second[copy] == core_pointer);
        end

        // Views of the write pointer on the read side lie between the read and the write
        // pointer, and a copy may lag the vote by one step
        if (known_now && write_views_good) begin
          l_write_stages_ordered :
          assert (behind(
              write_binary, write_first[copy]
          ) <= behind(
              write_binary, write_second[copy]
          ));
          l_write_second_lag :
          assert (behind(write_binary, write_second[copy]) <= write_seen_behind + 1);
          l_write_second_lead :
          assert (write_seen_behind <= behind(write_binary, write_second[copy]) + 1);
        end

        // Views of the read pointer on the write side lie behind the read pointer, no further
        // than the write side's room allows
        if (known_now && read_views_good) begin
          l_read_stages_ordered :
          assert (behind(read_binary, read_first[copy]) <= behind(read_binary, read_second[copy]));
          l_read_second_lag :
          assert (behind(read_binary, read_second[copy]) <= read_seen_behind + 1);
          l_read_second_lead :
          assert (read_seen_behind <= behind(read_binary, read_second[copy]) + 1);
        end
      end
    end

    // The first stages of all copies are within one step of each other
    for (genvar other = 0; other < 3; other++) begin : g_other
      always_comb begin
        if (!first_step && known_now && write_views_good) begin
          l_write_firsts_close :
          assert (behind(
              write_binary, write_first[copy]
          ) <= behind(
              write_binary, write_first[other]
          ) + 1);
        end
        if (!first_step && known_now && read_views_good) begin
          l_read_firsts_close :
          assert (behind(
              read_binary, read_first[copy]
          ) <= behind(
              read_binary, read_first[other]
          ) + 1);
        end
      end
    end
  end

  // The followed entry sits in its slot
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    always_comb begin
      if (!first_step && tracking_now
          && pointer_t'(slot) == ((read_binary + pointer_t'(ahead_now)) & pointer_t'(DEPTH - 1)))
          begin
        l_tracked_slot : assert (u_dut.storage[slot] == tracked_data_now);
      end
    end
  end

  // Reachability
  // Reads since the FIFO last became known, to see the pointers wrap
  logic [3:0] reads_known = '0;
  logic       late_seen = 1'b0;
  logic       early_zero_seen = 1'b0;

  always_ff @(posedge formal_clk) begin
    if (core_zeroed) begin
      reads_known <= '0;
    end else if (read_move && known && reads_known != '1) begin
      reads_known <= reads_known + 1'b1;
    end
    late_seen <= late_seen || (known && (write_held[0] || read_held[0]));
    early_zero_seen <= early_zero_seen || (core_zeroed && !core_final_zero);
  end

  always_comb begin
    if (!first_step) begin
      c_full : cover (known && write_full && flush_state == RUN);
      c_tracked_read : cover (read_move && tracking && ahead == '0);
      c_tracked_read_late :
      cover (read_move && tracking && ahead == '0 && reads_known >= 4'd4 && late_seen);
      c_wrap : cover (read_move && known && reads_known == 4'd10);
      c_second_flush : cover (core_final_zero && reads_known != '0);
      c_tracked_read_after_early_zero :
      cover (read_move && tracking && ahead == '0 && early_zero_seen);
    end
  end

  // Properties
  // Each has a concurrent twin of the same name in the FIFO's bound checker.
  always_comb begin
    if (!first_step) begin
      if (write_move && known) begin
        a_write_room : assert (occupancy < (COUNT_WIDTH + 1)'(DEPTH));
        a_free_not_promised : assert (int'(write_free_past) + int'(occupancy) <= DEPTH);
      end
      if (read_move && known) begin
        a_read_filled : assert (occupancy != '0);
      end
      if (read_move && tracking && ahead == '0) begin
        a_read_data : assert (read_data_past == tracked_data);
      end
    end
  end

endmodule
