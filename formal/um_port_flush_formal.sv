// Proof top of the port flush driving the crossing FIFO, with both clocks and both resets free
module um_port_flush_formal #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 4,
    // The port side writes (ingress) or reads (egress)
    parameter bit PORT_WRITES = 1'b1,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH) + 1
) (
    // The flops on this clock become flops of the proof's own step (formalff -clk2ff in the
    // script), so the ghost state below sees every step
    input logic formal_clk,

    input logic clk,
    input logic rst_n,
    input logic port_clk,
    input logic port_rst_n,

    // Each side moves when it may and this choice is set
    input logic             core_choice,
    input logic             port_choice,
    input logic [WIDTH-1:0] write_data,
    // Write that the data ghost follows
    input logic             track_choice
);

  typedef enum logic [2:0] {
    POWER_ON,
    RUN,
    DRAIN,
    PORT_ZEROED,
    CORE_ZEROED
  } flush_state_t;

  // Edges of one side's clock after a pointer change of the other side, by which the change has
  // passed both synchronizer stages
  localparam logic [1:0] SETTLED = 2'd3;

  logic                   core_pending;
  logic                   core_zero;
  logic                   core_run;
  logic                   port_pending;
  logic                   port_zero;
  logic                   port_run;

  logic                   write_clk;
  logic                   write_zero;
  logic                   write_enable;
  logic                   write_full;
  logic [COUNT_WIDTH-1:0] write_free;
  logic                   read_clk;
  logic                   read_zero;
  logic                   read_enable;
  logic                   read_empty;
  logic [      WIDTH-1:0] read_data;
  logic                   core_enable;
  logic                   port_enable;

  um_port_flush u_flush (
      .clk,
      .rst_n,
      .core_pending,
      .core_zero,
      .core_run,
      .port_clk,
      .port_rst_n,
      .port_pending,
      .port_zero,
      .port_run
  );

  // The crossing gates its port side with the port reset, and its core side runs only with its
  // own reset high, which core_run already includes
  assign port_enable = port_run && port_rst_n && port_choice
      && (PORT_WRITES ? !write_full : !read_empty);
  assign core_enable = core_run && core_choice && (PORT_WRITES ? !read_empty : !write_full);

  assign write_clk = PORT_WRITES ? port_clk : clk;
  assign read_clk = PORT_WRITES ? clk : port_clk;
  assign write_zero = PORT_WRITES ? port_zero : core_zero;
  assign read_zero = PORT_WRITES ? core_zero : port_zero;
  assign write_enable = PORT_WRITES ? port_enable : core_enable;
  assign read_enable = PORT_WRITES ? core_enable : port_enable;

  um_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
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
  logic                   clk_past;
  logic                   port_clk_past;
  logic                   rst_n_past;
  logic                   port_rst_n_past;
  logic                   core_choice_past;
  logic                   port_choice_past;
  logic                   write_zero_past;
  logic                   write_enable_past;
  logic [      WIDTH-1:0] write_data_past;
  logic                   read_zero_past;
  logic                   read_enable_past;
  logic [      WIDTH-1:0] read_data_past;
  logic [COUNT_WIDTH-1:0] write_free_past;

  always_ff @(posedge formal_clk) begin
    first_step        <= 1'b0;
    clk_past          <= clk;
    port_clk_past     <= port_clk;
    rst_n_past        <= rst_n;
    port_rst_n_past   <= port_rst_n;
    core_choice_past  <= core_choice;
    port_choice_past  <= port_choice;
    write_zero_past   <= write_zero;
    write_enable_past <= write_enable;
    write_data_past   <= write_data;
    read_zero_past    <= read_zero;
    read_enable_past  <= read_enable;
    read_data_past    <= read_data;
    write_free_past   <= write_free;
  end

  // Events of this step
  // A flop takes its input from the step before its clock's rising edge.
  logic core_edge;
  logic port_edge;
  logic write_edge;
  logic read_edge;
  logic write_move;
  logic read_move;
  logic port_move;
  logic core_move;
  logic port_zeroed;
  logic core_zeroed;
  logic core_request;

  assign core_edge = clk && !clk_past && !first_step;
  assign port_edge = port_clk && !port_clk_past && !first_step;
  assign write_edge = PORT_WRITES ? port_edge : core_edge;
  assign read_edge = PORT_WRITES ? core_edge : port_edge;
  assign write_move = write_edge && write_enable_past && !write_zero_past;
  assign read_move = read_edge && read_enable_past && !read_zero_past;
  assign port_move = PORT_WRITES ? write_move : read_move;
  assign core_move = PORT_WRITES ? read_move : write_move;
  assign port_zeroed = port_edge && (PORT_WRITES ? write_zero_past : read_zero_past);
  assign core_zeroed = core_edge && (PORT_WRITES ? read_zero_past : write_zero_past);
  assign core_request = core_edge && !rst_n_past;

  // Edge counts
  // Core edges from the first one in reset, and port edges after it
  logic       core_ticked = 1'b0;
  logic       core_ticked_now;
  logic       port_ticked = 1'b0;
  logic       port_ticked_now;
  logic       port_first_edge;
  logic       core_first_edge;
  logic       reset_seen = 1'b0;
  logic       reset_seen_now;
  logic [1:0] reset_edges = 2'd0;
  logic [1:0] reset_edges_now;
  logic [1:0] port_edges_after_reset = 2'd0;
  logic [1:0] port_edges_after_reset_now;

  assign core_ticked_now = core_ticked || core_edge;
  assign port_ticked_now = port_ticked || port_edge;
  assign core_first_edge = core_edge && !core_ticked;
  assign port_first_edge = port_edge && !port_ticked;
  assign reset_seen_now  = reset_seen || core_request;

  always_comb begin
    reset_edges_now = reset_edges;
    if (core_request && reset_edges != 2'd3) begin
      reset_edges_now = reset_edges + 2'd1;
    end
    port_edges_after_reset_now = port_edges_after_reset;
    if (reset_seen && port_edge && port_edges_after_reset != 2'd3) begin
      port_edges_after_reset_now = port_edges_after_reset + 2'd1;
    end
  end

  always_ff @(posedge formal_clk) begin
    core_ticked            <= core_ticked_now;
    port_ticked            <= port_ticked_now;
    reset_seen             <= reset_seen_now;
    reset_edges            <= reset_edges_now;
    port_edges_after_reset <= port_edges_after_reset_now;
  end

  // Environment
  // Inputs change only at an edge of their own clock, as flop outputs would. Both clocks start
  // low, and each may stop or run at any rate. At power-on rst_n is low for its first three
  // edges, and the port reset is low at every port edge up to the third one after the first core
  // edge in reset. After that both resets are free.
  always_comb begin
    if (first_step) begin
      assume (!clk && !port_clk);
    end else begin
      // A step in which neither clock moves changes nothing, so every step moves one
      assume (clk != clk_past || port_clk != port_clk_past);
    end
    if (!core_edge && !first_step) begin
      assume (rst_n == rst_n_past);
      assume (core_choice == core_choice_past);
    end
    if (!port_edge && !first_step) begin
      assume (port_rst_n == port_rst_n_past);
      assume (port_choice == port_choice_past);
    end
    if (!write_edge && !first_step) begin
      assume (write_data == write_data_past);
    end
    if (reset_edges_now != 2'd3) begin
      assume (!rst_n);
    end
    if (port_edges_after_reset_now != 2'd3) begin
      assume (!port_rst_n);
    end
  end

  // Flush order
  // The states are those that the crossing FIFO's proof assumes, here followed from the events.
  // A flush starts with a core reset. The port side may go on until it first zeroes. The core
  // side's zero that ends the flush comes once its clock has had three edges since the port's
  // pointer last changed. The port side runs again no sooner than the third edge of its own
  // clock after that zero.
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
  logic               requested = 1'b0;
  logic               ever_run = 1'b0;

  assign port_first_zero = port_zeroed && (flush_state == DRAIN || flush_state == POWER_ON);
  assign port_change = port_move || port_first_zero || port_first_edge;
  // The port side resumes when it may move again, which the order properties below require to
  // come at least three port edges after the core side's zero
  assign port_resumes = flush_state == CORE_ZEROED && port_run && port_rst_n;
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
    if (core_zeroed || core_first_edge) begin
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
      // A core reset before the port side resumes leaves it free to resume, and it then drains
      // until its first zero. One that zeroes first has not moved.
      CORE_ZEROED: begin
        if (port_zeroed) begin
          flush_state_now = PORT_ZEROED;
        end else if (port_resumes) begin
          flush_state_now = (requested || core_request) ? DRAIN : RUN;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge formal_clk) begin
    flush_state <= flush_state_now;
    core_edges  <= core_edges_now;
    port_edges  <= port_edges_now;
    ever_run    <= ever_run || flush_state_now == RUN;
    requested   <= flush_state_now == CORE_ZEROED && (requested || core_request);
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

  // Reachability
  logic [2:0] runs = '0;
  logic [3:0] reads_known = '0;

  always_ff @(posedge formal_clk) begin
    if (port_resumes && runs != '1) begin
      runs <= runs + 1'b1;
    end
    if (read_move && known && reads_known != '1) begin
      reads_known <= reads_known + 1'b1;
    end
  end

  always_comb begin
    if (!first_step) begin
      c_first_run : cover (flush_state == RUN && runs == 3'd1);
      c_tracked_read : cover (read_move && tracking && ahead == '0);
      c_full : cover (known && write_full && flush_state == RUN);
      c_second_run : cover (flush_state == RUN && runs == 3'd2);
      c_read_after_flush : cover (read_move && known && runs == 3'd2);
    end
  end

  // Properties
  // The first group is the order of zeros and runs that the crossing FIFO's proof assumes, apart
  // from the core side's first move, which may come before the port side runs. The second group
  // is the FIFO's own properties against the true occupancy.
  always_comb begin
    if (!first_step) begin
      a_port_moves_in_run :
      assert (!port_enable || flush_state_now == RUN || flush_state_now == DRAIN);
      a_core_moves_after_zero :
      assert (!core_enable || flush_state_now == RUN || flush_state_now == CORE_ZEROED);
      a_port_zero_in_flush : assert (!port_zero || flush_state_now != RUN);
      a_core_zero_in_flush :
      assert (!core_zero || (flush_state_now != RUN && flush_state_now != DRAIN));
      if (core_zeroed) begin
        a_core_zero_settled :
        assert (core_edges == SETTLED && (flush_state == PORT_ZEROED
            || flush_state == CORE_ZEROED));
      end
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
