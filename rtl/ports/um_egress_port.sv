// Port side of an egress crossing.
// We take rows from the two banks in turn and keep a syndrome register on each bank's head. A row
// moves only when this cycle's syndrome equals the registered one and that one is correctable,
// and the registered syndrome corrects it on its way into the three output register copies. The
// voted port state also carries the drop after a port reset, the closing beat and the stop.
module um_egress_port
  import um_pkg::*;
  import um_unpack_pkg::*;
  import um_secded_pkg::*;
#(
    localparam int unsigned BANKS = 2,
    localparam int unsigned COPIES = 3,
    localparam int unsigned DROP_COUNT_WIDTH = 3
) (
    input  logic                                              m_clk,
    input  logic                                              m_rst_n,
    // Flush
    input  logic                                              port_pending,
    input  logic                                              port_zero,
    input  logic                                              port_run,
    // Bank heads
    input  logic       [     BANKS-1:0]                       bank_empty,
    input  coded_row_t [     BANKS-1:0]                       bank_head,
    output logic       [     BANKS-1:0]                       bank_read,
    // State copies that cross to the core side
    output logic       [    COPIES-1:0][DROP_COUNT_WIDTH-1:0] drop_count_copy,
    output logic       [    COPIES-1:0]                       stop_copy,
    // Port
    output logic                                              m_tvalid,
    input  logic                                              m_tready,
    output logic       [BEAT_WIDTH-1:0]                       m_tdata,
    output logic       [KEEP_WIDTH-1:0]                       m_tkeep,
    output logic                                              m_tlast,
    output logic                                              m_tuser
);

  localparam int unsigned KEEP_BYTES_PER_DWORD = 4;

  typedef struct packed {
    logic [META_CHECK_WIDTH-1:0]                   meta;
    logic [ROW_GROUPS-1:0][SECDED_CHECK_WIDTH-1:0] groups;
  } syndrome_t;

  typedef struct packed {
    logic        tuser;
    egress_row_t row;
  } output_t;

  typedef struct packed {
    logic                        valid;
    logic                        bank;
    logic                        open;
    logic                        closing;
    logic                        dropping;
    logic                        stop;
    logic [DROP_COUNT_WIDTH-1:0] drop_count;
  } state_t;

  function automatic logic [DROP_COUNT_WIDTH-1:0] gray_step(
      input logic [DROP_COUNT_WIDTH-1:0] gray);
    logic [DROP_COUNT_WIDTH-1:0] binary;
    for (int bit_index = 0; bit_index < DROP_COUNT_WIDTH; bit_index++) begin
      binary[bit_index] = ^(gray >> bit_index);
    end
    binary = binary + DROP_COUNT_WIDTH'(1);
    return binary ^ (binary >> 1);
  endfunction

  syndrome_t   [ BANKS-1:0] syndrome_now;
  syndrome_t   [ BANKS-1:0] syndrome_held;
  logic        [ BANKS-1:0] syndrome_equal;
  logic        [ BANKS-1:0] correctable;
  egress_row_t [ BANKS-1:0] corrected;

  state_t      [COPIES-1:0] state_copy;
  state_t                   state;
  state_t                   state_next;
  output_t                  out;
  output_t                  out_next;
  output_t                  closing_beat;

  logic                     head_present;
  logic                     head_checked;
  logic                     running;
  logic                     taken;
  logic                     free;
  logic                     open_after_take;
  logic                     row_ready;
  logic                     dropping_now;
  logic                     drop_start;
  logic                     moved;
  logic                     drop_read;
  logic                     closing_load;
  logic                     stop_set;

  // Syndromes of both bank heads
  // The registers load in every cycle, in a flush and a port reset too, and are not reset.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar group = 0; group < ROW_GROUPS; group++) begin : g_group
      logic [SECDED_CHECK_WIDTH-1:0] recomputed;

      um_secded_encode u_encode (
          .data (bank_head[bank].data[group*SECDED_DATA_WIDTH+:SECDED_DATA_WIDTH]),
          .check(recomputed)
      );

      assign syndrome_now[bank].groups[group] =
          recomputed ^ bank_head[bank].data_check[group*SECDED_CHECK_WIDTH+:SECDED_CHECK_WIDTH];
    end

    assign syndrome_now[bank].meta = meta_check_bits(
        bank_head[bank].meta
    ) ^ bank_head[bank].meta_check;

    always_ff @(posedge m_clk) begin
      syndrome_held[bank] <= syndrome_now[bank];
    end

    assign syndrome_equal[bank] = syndrome_now[bank] == syndrome_held[bank];

    // Locate and correct by the registered syndrome
    always_comb begin
      logic [        ROW_GROUPS-1:0] group_double;
      logic                          meta_double;
      logic [ $bits(row_meta_t)-1:0] meta_hit;
      logic [SECDED_CHECK_WIDTH-1:0] group_syndrome;
      logic [ SECDED_DATA_WIDTH-1:0] data_hit;

      for (int group = 0; group < ROW_GROUPS; group++) begin
        group_syndrome = syndrome_held[bank].groups[group];
        for (int bit_index = 0; bit_index < SECDED_DATA_WIDTH; bit_index++) begin
          data_hit[bit_index] = group_syndrome == SECDED_COLUMNS[bit_index];
        end
        corrected[bank].data[group*SECDED_DATA_WIDTH+:SECDED_DATA_WIDTH] =
            bank_head[bank].data[group*SECDED_DATA_WIDTH+:SECDED_DATA_WIDTH] ^ data_hit;
        group_double[group] = group_syndrome != '0 && data_hit == '0 &&
            (group_syndrome & (group_syndrome - SECDED_CHECK_WIDTH'(1))) != '0;
      end

      for (int bit_index = 0; bit_index < $bits(row_meta_t); bit_index++) begin
        meta_hit[bit_index] = syndrome_held[bank].meta == META_COLUMNS[bit_index];
      end
      corrected[bank].meta = bank_head[bank].meta ^ meta_hit;
      meta_double = syndrome_held[bank].meta != '0 && meta_hit == '0 &&
          (syndrome_held[bank].meta & (syndrome_held[bank].meta - META_CHECK_WIDTH'(1))) != '0;

      correctable[bank] = group_double == '0 && !meta_double;
    end
  end

  // Port state in three copies
  // Each copy takes the vote back in every cycle and feeds its own synchronizers, so an upset of
  // one copy is outvoted on both sides. The state has no reset: the flush zeroes it, and the
  // port reset rules keep its power-on values off the port until then.
  always_comb begin
    for (int bit_index = 0; bit_index < $bits(state_t); bit_index++) begin
      state[bit_index] = (state_copy[0][bit_index] && state_copy[1][bit_index]) ||
          (state_copy[0][bit_index] && state_copy[2][bit_index]) ||
          (state_copy[1][bit_index] && state_copy[2][bit_index]);
    end
  end

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    always_ff @(posedge m_clk) begin
      state_copy[copy] <= state_next;
    end

    assign drop_count_copy[copy] = state_copy[copy].drop_count;
    assign stop_copy[copy] = state_copy[copy].stop;
  end

  // Handshake
  assign running = port_run && m_rst_n;
  assign taken = state.valid && m_rst_n && m_tready;
  assign free = !state.valid || taken;
  assign open_after_take = taken ? !out.row.meta.last : state.open;

  // Head check
  assign head_present = !bank_empty[state.bank];
  assign head_checked = head_present && syndrome_equal[state.bank];
  assign row_ready = running && !state.closing && !state.stop && head_checked &&
      correctable[state.bank];
  assign stop_set = running && head_checked && !correctable[state.bank];

  // Moves
  // A drop reads rows only once the output register is empty, so a beat there with TLAST ends
  // the drop before any row is read.
  assign drop_start = !m_rst_n && state.open && port_run && !state.closing &&
      !(state.valid && out.tuser);
  assign dropping_now = state.dropping || drop_start;
  assign moved = row_ready && !dropping_now && free;
  assign drop_read = row_ready && dropping_now && !state.valid;
  assign closing_load = running && state.closing && open_after_take && free;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_read
    assign bank_read[bank] = (moved || drop_read) && state.bank == 1'(bank);
  end

  always_comb begin
    state_next = state;
    if (!m_rst_n) begin
      // Port reset: forget the sink's message, count it once if the port ran, and drop the rest.
      // A beat held from before a flush goes with the closing beat owed after it, because the
      // core reset has lost the rest of its message.
      state_next.open = 1'b0;
      state_next.closing = 1'b0;
      if (drop_start) begin
        state_next.drop_count = gray_step(state.drop_count);
      end
      state_next.dropping = dropping_now;
      if (port_pending || state.closing || (state.valid && out.tuser)) begin
        state_next.valid = 1'b0;
      end else if (dropping_now && state.valid) begin
        state_next.valid = 1'b0;
        state_next.dropping = !out.row.meta.last;
      end
    end else if (port_zero) begin
      // Flush: keep only the beat on offer, and owe the sink a closing beat
      state_next.valid = state.valid && !taken;
      state_next.bank = 1'b0;
      state_next.open = open_after_take;
      state_next.closing = 1'b1;
      state_next.dropping = 1'b0;
      state_next.stop = 1'b0;
      state_next.drop_count = '0;
    end else begin
      state_next.open  = open_after_take;
      state_next.valid = (state.valid && !taken) || moved || closing_load;
      if (running && state.closing && free) begin
        state_next.closing = 1'b0;
      end
      if (drop_read && corrected[state.bank].meta.last) begin
        state_next.dropping = 1'b0;
      end
      state_next.bank = state.bank ^ (moved || drop_read);
      state_next.stop = state.stop || stop_set;
    end
  end

  // Output register
  // It loads whenever it is free, so its enable waits for neither the check nor the drop. The
  // valid flag alone says whether the load was a move.
  always_comb begin
    closing_beat = '0;
    closing_beat.tuser = 1'b1;
    closing_beat.row.meta.last = 1'b1;
  end

  always_comb begin
    if (state.closing) begin
      out_next = closing_beat;
    end else begin
      out_next.tuser = 1'b0;
      out_next.row   = corrected[state.bank];
    end
  end

  um_vote_reg #(
      .WIDTH($bits(output_t))
  ) u_output (
      .clk  (m_clk),
      .rst_n(1'b1),
      .load (free),
      .d    (out_next),
      .q    (out)
  );

  // Port outputs
  assign m_tvalid = state.valid && m_rst_n;
  assign m_tdata  = out.row.data;
  assign m_tlast  = out.row.meta.last;
  assign m_tuser  = out.tuser;

  always_comb begin
    if (out.row.meta.dwords == '0) begin
      m_tkeep = '1;
    end else begin
      m_tkeep = KEEP_WIDTH'((64'(1) << (KEEP_BYTES_PER_DWORD * out.row.meta.dwords)) - 1);
    end
  end

endmodule
