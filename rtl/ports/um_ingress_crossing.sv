// Crossing of one s_axisN port from its own clock to the core clock. The port side takes beats
// into a port register with their data and control parity, writes them into an 8-entry
// asynchronous FIFO, and writes a reset marker when a port reset cuts an open message. The core
// side offers the FIFO's head straight to the packer's port register, offers a marker that
// follows an open message as the abort beat and drops any other, and checks the control parity.
// A core reset flushes the FIFO through um_port_flush, after which the port side drains a cut
// message up to its TLAST.
module um_ingress_crossing
  import um_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         session,
    output logic                         core_pending,
    output logic                         core_port_reset,
    output logic                         core_fault,
    output logic                         core_tvalid,
    input  logic                         core_tready,
    output logic [       BEAT_WIDTH-1:0] core_tdata,
    output logic [       KEEP_WIDTH-1:0] core_tkeep,
    output logic                         core_tlast,
    output logic [BEAT_PARITY_WIDTH-1:0] core_parity,
    input  logic                         s_clk,
    input  logic                         s_rst_n,
    input  logic                         s_tvalid,
    output logic                         s_tready,
    input  logic [       BEAT_WIDTH-1:0] s_tdata,
    input  logic [       KEEP_WIDTH-1:0] s_tkeep,
    input  logic                         s_tlast
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH) + 1;
  localparam int unsigned COPIES = 3;
  localparam logic [KEEP_WIDTH-1:0] ABORT_KEEP = {{(KEEP_WIDTH - 1) {1'b1}}, 1'b0};

  typedef struct packed {
    logic                         marker;
    logic                         last;
    logic [KEEP_WIDTH-1:0]        keep;
    logic                         control_parity;
    logic [BEAT_PARITY_WIDTH-1:0] data_parity;
    logic [BEAT_WIDTH-1:0]        data;
  } entry_t;

  localparam int unsigned ENTRY_WIDTH = $bits(entry_t);

  typedef struct packed {
    logic ready;
    logic room;
    logic entry_valid;
    logic source_open;
    logic marker_owed;
    logic draining;
  } port_state_t;

  function automatic logic control_parity(input logic [KEEP_WIDTH-1:0] keep, input logic last,
                                          input logic marker);
    return ^{keep, last, marker};
  endfunction

  function automatic logic majority(input logic [COPIES-1:0] copies);
    return (copies[0] & copies[1]) | (copies[0] & copies[2]) | (copies[1] & copies[2]);
  endfunction

  // Flush phases
  logic                          port_pending;
  logic                          port_zero;
  logic                          port_run;
  logic                          core_zero;
  logic                          core_run;

  // FIFO
  logic                          write_enable;
  logic                          write_full;
  logic        [COUNT_WIDTH-1:0] write_free;
  logic                          read_enable;
  logic                          read_empty;
  entry_t                        head;

  // Port side
  port_state_t                   port_state_q;
  port_state_t                   port_state_d;
  entry_t                        port_entry_q;
  entry_t                        port_entry_d;
  entry_t                        marker_entry;
  logic                          moving;
  logic                          take;
  logic                          marker_load;
  logic                          entering;
  logic                          entry_free;
  logic        [     COPIES-1:0] session_seen_copy;
  logic                          session_seen;
  logic        [     COPIES-1:0] port_reset_copy;

  // Core side
  logic                          message_open_q;
  logic                          message_open_d;
  logic                          head_ready;
  logic                          head_bad;
  logic                          fault_q;
  logic        [     COPIES-1:0] session_copy;
  logic        [     COPIES-1:0] port_reset_seen_copy;

  um_port_flush u_flush (
      .clk,
      .rst_n,
      .core_pending,
      .core_zero,
      .core_run,
      .port_clk  (s_clk),
      .port_rst_n(s_rst_n),
      .port_pending,
      .port_zero,
      .port_run
  );

  um_async_fifo #(
      .WIDTH(ENTRY_WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .write_clk (s_clk),
      .write_zero(port_zero),
      .write_enable,
      .write_data(port_entry_q),
      .write_full,
      .write_free,
      .read_clk  (clk),
      .read_zero (core_zero),
      .read_enable,
      .read_empty,
      .read_data (head)
  );

  // Port handshake
  assign s_tready = s_rst_n & port_state_q.ready;
  assign take = s_tvalid & s_tready;
  assign moving = s_rst_n & port_run & ~port_zero;

  // Port register
  // The register holds one entry on its way into the FIFO, so that the port's inputs reach a
  // single register at the pins and the data parity is formed from s_tdata alone. It reloads in
  // every cycle in which it is free, and s_tvalid drives only its valid flag. The marker is
  // written as the abort beat it may become, so the core side only decides whether to offer it.
  assign marker_entry = '{
          marker: 1'b1,
          last: 1'b1,
          keep: ABORT_KEEP,
          control_parity: control_parity(ABORT_KEEP, 1'b1, 1'b1),
          data_parity: '0,
          data: '0
      };

  always_comb begin
    port_entry_d = '{
        marker: 1'b0,
        last: s_tlast,
        keep: s_tkeep,
        control_parity: control_parity(s_tkeep, s_tlast, 1'b0),
        data_parity: beat_parity(s_tdata),
        data: s_tdata
    };
    if (port_state_q.marker_owed) begin
      port_entry_d = marker_entry;
    end
  end

  assign write_enable = port_state_q.entry_valid & moving & ~write_full;
  assign entry_free   = ~port_state_q.entry_valid | write_enable;

  always_ff @(posedge s_clk) begin
    if (entry_free) begin
      port_entry_q <= port_entry_d;
    end
  end

  // Port state
  // The ready flag is computed in every cycle, also during a port reset, so that the first cycle
  // after the reset can take a beat. It is low while the port side sees a flush pending.
  assign marker_load = port_state_q.marker_owed & port_state_q.room & moving;
  assign entering = (take & ~port_state_q.draining) | marker_load;

  always_comb begin
    port_state_d = port_state_q;

    if (port_zero) begin
      port_state_d.entry_valid = 1'b0;
    end else begin
      port_state_d.entry_valid = (port_state_q.entry_valid & ~write_enable) | entering;
    end

    if (!s_rst_n) begin
      port_state_d.source_open = 1'b0;
    end else if (take) begin
      port_state_d.source_open = ~s_tlast;
    end

    // The source forgets its open message in a port reset, so the marker closes it behind the
    // beats already taken. A message being drained after a flush gets none.
    if (!s_rst_n) begin
      port_state_d.marker_owed = port_state_q.marker_owed
          | (port_state_q.source_open & ~port_state_q.draining);
    end else if (port_zero || marker_load) begin
      port_state_d.marker_owed = 1'b0;
    end

    if (!s_rst_n) begin
      port_state_d.draining = 1'b0;
    end else if (port_zero) begin
      port_state_d.draining = port_state_d.source_open;
    end else if (take && s_tlast) begin
      port_state_d.draining = 1'b0;
    end

    // An entry may enter the register at the next edge if the register will be empty then, or
    // if the FIFO will have room for the entry it holds. Room only grows while the read pointer
    // crosses, so the free count of this cycle less this cycle's write is a safe bound.
    port_state_d.room = ~port_state_d.entry_valid | (write_free > COUNT_WIDTH'(write_enable));

    port_state_d.ready = port_run & ~port_pending
        & (port_state_d.draining
           | (port_state_d.room & session_seen & ~port_state_d.marker_owed));
  end

  um_vote_reg #(
      .WIDTH($bits(port_state_t))
  ) u_port_state (
      .clk  (s_clk),
      .rst_n(1'b1),
      .load (1'b1),
      .d    (port_state_d),
      .q    (port_state_q)
  );

  // Session and port reset crossings
  // Each copy crosses from its own flop through its own synchronizer and is voted after it
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        session_copy[copy] <= 1'b0;
      end else begin
        session_copy[copy] <= session;
      end
    end

    always_ff @(posedge s_clk) begin
      port_reset_copy[copy] <= s_rst_n;
    end

    um_sync u_session_sync (
        .clk     (s_clk),
        .rst_n   (1'b1),
        .async_in(session_copy[copy]),
        .sync_out(session_seen_copy[copy])
    );

    um_sync u_port_reset_sync (
        .clk     (clk),
        .rst_n   (1'b1),
        .async_in(port_reset_copy[copy]),
        .sync_out(port_reset_seen_copy[copy])
    );
  end

  assign session_seen = majority(session_seen_copy);
  assign core_port_reset = ~majority(port_reset_seen_copy);

  // Core side
  // A marker behind a message the packer has open is offered as the abort beat, and any other
  // marker is dropped
  assign head_ready = core_run & ~read_empty;
  assign core_tvalid = head_ready & (~head.marker | message_open_q);
  assign read_enable = (core_tvalid & core_tready) | (head_ready & head.marker & ~message_open_q);

  always_comb begin
    message_open_d = message_open_q;
    if (core_zero) begin
      message_open_d = 1'b0;
    end else if (core_tvalid && core_tready) begin
      message_open_d = ~head.last;
    end
  end

  um_vote_reg #(
      .WIDTH(1)
  ) u_message_open (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (message_open_d),
      .q   (message_open_q)
  );

  // Control parity
  // Checked in every cycle in which an entry is at the head, markers included. The packer's own
  // parity over TKEEP and TLAST only starts in its port register.
  assign head_bad = head_ready & (head.control_parity != control_parity(
      head.keep, head.last, head.marker
  ));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_q <= 1'b0;
    end else begin
      fault_q <= head_bad;
    end
  end

  assign core_fault  = fault_q;
  assign core_tdata  = head.data;
  assign core_tkeep  = head.keep;
  assign core_tlast  = head.last;
  assign core_parity = head.data_parity;

endmodule
