// Receive checker window arithmetic: sequence numbers from E to E + 31, one slot each
package um_rx_check_pkg;
  import um_pkg::*;

  localparam int unsigned WINDOW = HOLD_DEPTH;
  localparam int unsigned SLOT_WIDTH = $clog2(WINDOW);
  localparam int unsigned LENGTH_WIDTH = SLOT_WIDTH + 1;
  localparam int unsigned BAD_RUN_WIDTH = SLOT_WIDTH + 1;
  localparam int unsigned STAMP_WIDTH = 11;

  typedef logic [WINDOW-1:0] window_t;
  typedef logic [SLOT_WIDTH-1:0] slot_t;
  typedef logic [LENGTH_WIDTH-1:0] length_t;

  // What a judged flit reports, one cycle after its verdict
  typedef struct packed {
    logic                      good_control;
    logic                      good_traffic;
    logic                      bad_flit;
    logic                      corrected_valid;
    logic [NUM_LANES-1:0][1:0] lane_corrected;
    logic [NUM_LANES-1:0]      lane_uncorrectable;
    logic                      received;
    logic                      uncorrectable;
    logic                      crc_error;
    logic                      duplicate;
    logic                      hold_overflow;
    logic                      protocol_error;
  } verdict_report_t;

  // Link control of a good idle or payload flit, for the replay controller and credit manager
  typedef struct packed {
    logic       valid;
    link_ctrl_t link_ctrl;
  } received_lc_t;

  // Flags of a decoder result in V0
  typedef struct packed {
    logic valid;
    logic judge;
    logic up;
  } v0_flags_t;

  // Fields of a result header that decide the link control reported
  typedef struct packed {
    flit_type_e flit_type;
    link_ctrl_t link_ctrl;
  } v0_control_t;

  // What happens to a flit's corrected beats
  typedef struct packed {
    logic                          valid;
    logic                          write;
    logic [SEQ_WIDTH-1:0]          seq;
    logic [RECORD_COUNT_WIDTH-1:0] record_count;
    directory_t                    directory;
  } disposition_t;

  // Slots at or above `slot`
  function automatic window_t slots_from(input slot_t slot);
    window_t mask;
    for (int unsigned index = 0; index < WINDOW; index++) begin
      mask[index] = index >= slot;
    end
    return mask;
  endfunction

  // Slots of `length` consecutive numbers from the one in `start`, wrapping
  function automatic window_t window_range(input slot_t start, input length_t length);
    slot_t   stop;
    window_t from_start;
    window_t from_stop;
    stop = start + slot_t'(length);
    from_start = slots_from(start);
    from_stop = slots_from(stop);
    if (length[SLOT_WIDTH]) begin
      return '1;
    end else if (start <= stop) begin
      return from_start & ~from_stop;
    end else begin
      return from_start | ~from_stop;
    end
  endfunction

  // Distance from `start` to the first set slot, going up and wrapping
  function automatic slot_t first_set_from(input window_t vector, input slot_t start);
    window_t upper;
    window_t pick;
    slot_t   index;
    upper = vector & slots_from(start);
    pick  = (upper != '0) ? upper : vector;
    index = '0;
    for (int position = WINDOW - 1; position >= 0; position--) begin
      if (pick[position]) index = slot_t'(position);
    end
    return index - start;
  endfunction

  function automatic window_t slot_bit(input slot_t slot);
    window_t mask;
    mask = '0;
    mask[slot] = 1'b1;
    return mask;
  endfunction

endpackage
