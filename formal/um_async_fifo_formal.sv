// Proof top for the crossing FIFO with both clocks free and the flush reduced to the order of zeroes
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
  logic             first_step = 1'b1;
  logic             write_clk_past;
  logic             read_clk_past;
  logic             write_zero_past;
  logic             write_enable_past;
  logic [WIDTH-1:0] write_data_past;
  logic             read_zero_past;
  logic             read_enable_past;
  logic [WIDTH-1:0] read_data_past;
  logic             flush_request_past;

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

  // Flush order
  // At power-on a flush is pending and neither side moves. The core side stops at once when a
  // flush starts, and the port side may go on until it first zeroes. The core side zeroes after its clock has seen the port's
  // zeroed pointer settle, and the port side runs again once its clock has seen the core's.
  flush_state_t       flush_state = POWER_ON;
  flush_state_t       flush_state_now;
  logic         [1:0] core_edges = 2'd0;
  logic         [1:0] core_edges_now;
  logic         [1:0] port_edges = 2'd0;
  logic         [1:0] port_edges_now;
  logic               port_first_zero;
  logic               port_change;
  logic               port_resumes;

  // The first zero of a flush drops the contents, and later ones find the pointer at zero
  assign port_first_zero = port_zeroed && (flush_state == DRAIN || flush_state == POWER_ON);
  assign port_change = port_move || port_first_zero;
  assign port_resumes = port_edge && port_edges_now == SETTLED;

  always_comb begin
    core_edges_now = core_edges;
    if (port_change) begin
      core_edges_now = 2'd0;
    end else if (core_edge && core_edges != SETTLED) begin
      core_edges_now = core_edges + 2'd1;
    end
    port_edges_now = port_edges;
    if (core_zeroed || core_move) begin
      port_edges_now = 2'd0;
    end else if (port_edge && port_edges != SETTLED) begin
      port_edges_now = port_edges + 2'd1;
    end
  end

  always_comb begin
    flush_state_now = flush_state;
    unique case (flush_state)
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
        if (core_zeroed && !core_request) begin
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
    assume (!core_zero || ((flush_state_now == PORT_ZEROED || flush_state_now == CORE_ZEROED)
        && core_edges_now == SETTLED));
  end

  // True occupancy
  // It is known from the core side's zero until the port side next zeroes.
  logic                 known = 1'b0;
  logic                 known_now;
  logic [COUNT_WIDTH:0] occupancy = '0;
  logic [COUNT_WIDTH:0] occupancy_now;

  always_comb begin
    known_now = known;
    occupancy_now = occupancy + (COUNT_WIDTH + 1)'(write_move) - (COUNT_WIDTH + 1)'(read_move);
    if (core_zeroed) begin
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

  // Properties
  // Each has a concurrent twin in the FIFO's bound checker.
  always_comb begin
    if (!first_step) begin
      // a_write_room
      if (write_move && known) begin
        assert (occupancy < (COUNT_WIDTH + 1)'(DEPTH));
      end
      // a_read_filled
      if (read_move && known) begin
        assert (occupancy != '0);
      end
      // a_read_data
      if (read_move && tracking && ahead == '0) begin
        assert (read_data_past == tracked_data);
      end
    end
  end

endmodule
