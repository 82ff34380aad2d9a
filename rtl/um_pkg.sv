// Umangite-LL shared widths, flit fields, encodings and types
package um_pkg;

  // Geometry
  localparam int unsigned NUM_LANES = 4;
  localparam int unsigned LANE_WIDTH = 64;
  localparam int unsigned LANE_BYTES = LANE_WIDTH / 8;
  localparam int unsigned NUM_CLASSES = 4;
  localparam int unsigned CLASS_WIDTH = 2;
  localparam int unsigned BEAT_WIDTH = 256;
  localparam int unsigned BEAT_BYTES = BEAT_WIDTH / 8;
  localparam int unsigned BEAT_DWORDS = BEAT_BYTES / 4;
  localparam int unsigned KEEP_WIDTH = BEAT_BYTES;
  localparam int unsigned FLIT_BYTES = 256;
  localparam int unsigned BEATS_PER_FLIT = FLIT_BYTES / BEAT_BYTES;
  localparam int unsigned BEAT_INDEX_WIDTH = $clog2(BEATS_PER_FLIT);
  localparam int unsigned FLIT_BYTE_INDEX_WIDTH = $clog2(FLIT_BYTES);

  // Parity of the transmit data in front of the CRC, one bit per 16-bit group of flit bytes
  localparam int unsigned PARITY_GROUP_WIDTH = 16;
  localparam int unsigned BEAT_PARITY_WIDTH = BEAT_WIDTH / PARITY_GROUP_WIDTH;

  // Flit byte map
  localparam int unsigned HEADER_BYTE = 0;
  localparam int unsigned HEADER_BYTES = 2;
  localparam int unsigned LINK_CTRL_BYTE = 2;
  localparam int unsigned LINK_CTRL_BYTES = 4;
  localparam int unsigned PAYLOAD_BYTE = 6;
  localparam int unsigned PAYLOAD_BYTES = 236;
  localparam int unsigned PAYLOAD_DWORDS = PAYLOAD_BYTES / 4;
  localparam int unsigned CRC_BYTE = 242;
  localparam int unsigned CRC_BYTES = 8;
  localparam int unsigned CRC_COVERED_BYTES = CRC_BYTE;
  localparam int unsigned FEC_BYTE = 250;
  localparam int unsigned FEC_BYTES = 6;

  // Record directory: record r sits at flit byte DIRECTORY_TOP_BYTE - r
  localparam int unsigned MAX_RECORDS = 15;
  localparam int unsigned RECORD_COUNT_WIDTH = 4;
  localparam int unsigned DIRECTORY_TOP_BYTE = 241;
  localparam int unsigned DIRECTORY_BYTES = 16;
  localparam int unsigned DIRECTORY_BASE_BYTE = DIRECTORY_TOP_BYTE + 1 - DIRECTORY_BYTES;
  localparam int unsigned DWORD_INDEX_WIDTH = 6;

  // Messages and receive rows
  localparam int unsigned MIN_MESSAGE_DWORDS = 2;
  localparam int unsigned MAX_MESSAGE_DWORDS = 128;
  localparam int unsigned MAX_MESSAGE_BEATS = MAX_MESSAGE_DWORDS / BEAT_DWORDS;
  localparam int unsigned ROW_DWORDS = 8;
  localparam int unsigned ROWS_PER_CLASS = 128;
  localparam int unsigned ROW_COUNT_WIDTH = 8;
  localparam int unsigned ROWS_PER_CREDIT = 8;
  localparam int unsigned CREDITS_PER_CLASS = ROWS_PER_CLASS / ROWS_PER_CREDIT;
  localparam int unsigned CREDIT_COUNTER_WIDTH = 5;
  localparam int unsigned START_CREDIT_ROWS = 16;

  // Reliability
  localparam int unsigned SEQ_WIDTH = 10;
  localparam int unsigned SEQ_SPACE = 1 << SEQ_WIDTH;
  localparam int unsigned RETRY_DEPTH = 64;
  localparam int unsigned HOLD_DEPTH = 32;

  // Lanes and alignment blocks
  localparam int unsigned BLOCK_PERIOD = 1025;
  localparam int unsigned WORDS_PER_BLOCK_PERIOD = BLOCK_PERIOD - 1;
  localparam int unsigned BLOCK_COUNTER_WIDTH = 11;
  localparam int unsigned MAX_SKEW_CYCLES = 16;
  localparam logic [23:0] BLOCK_MARKER = 24'hC53A9E;

  // Scrambler: x^25 + x^12 + x^5 + x + 1, keystream k[n+25] = k[n+12] ^ k[n+5] ^ k[n+1] ^ k[n]
  localparam int unsigned SCRAMBLER_DEGREE = 25;
  localparam logic [24:0] SCRAMBLER_TAPS = 25'h0001023;
  localparam logic [24:0] SCRAMBLER_SEED_BASE = 25'h15A3C6B;

  // CRC-64/XZ (ECMA-182 polynomial, reflected, init and final XOR all ones)
  localparam logic [63:0] CRC64_POLY = 64'h42F0E1EBA9EA3693;
  localparam logic [63:0] CRC64_POLY_REFLECTED = 64'hC96C5795D7870F42;
  localparam logic [63:0] CRC64_INIT = '1;
  localparam logic [63:0] CRC64_XOR_OUT = '1;

  // Reed-Solomon: GF(2^8) with x^8 + x^4 + x^3 + x^2 + 1, roots alpha^0 and alpha^1
  localparam int unsigned FEC_CODEWORDS = 3;
  localparam logic [8:0] GF_POLY = 9'h11D;
  localparam logic [7:0] RS_GENERATOR_1 = 8'h03;
  localparam logic [7:0] RS_GENERATOR_0 = 8'h02;

  // Parameter block CRC-8: x^8 + x^2 + x + 1, init 0, bits 55 down to 0
  localparam logic [7:0] BLOCK_CRC8_POLY = 8'h07;

  // Flit header
  typedef enum logic [1:0] {
    FLIT_PAYLOAD  = 2'd0,
    FLIT_IDLE     = 2'd1,
    FLIT_CONTROL  = 2'd2,
    FLIT_RESERVED = 2'd3
  } flit_type_e;

  typedef struct packed {
    logic [RECORD_COUNT_WIDTH-1:0] record_count;
    flit_type_e                    flit_type;
    logic [SEQ_WIDTH-1:0]          seq;
  } flit_header_t;

  // Link control
  typedef enum logic [1:0] {
    LC_NONE   = 2'd0,
    LC_ACK    = 2'd1,
    LC_NAK    = 2'd2,
    LC_GOBACK = 2'd3
  } lc_kind_e;

  typedef logic [NUM_CLASSES-1:0][CREDIT_COUNTER_WIDTH-1:0] credit_counters_t;

  typedef struct packed {
    credit_counters_t     credit;
    logic [SEQ_WIDTH-1:0] seq;
    lc_kind_e             kind;
  } link_ctrl_t;

  // Directory records
  localparam logic [5:0] RECORD_POSITION_MAX = 6'd58;
  localparam logic [5:0] RECORD_RESERVED = 6'd59;
  localparam logic [5:0] RECORD_PAUSE = 6'd60;
  localparam logic [5:0] RECORD_ABORT = 6'd61;
  localparam logic [5:0] RECORD_PAD = 6'd62;
  localparam logic [5:0] RECORD_START = 6'd63;

  typedef struct packed {
    logic [CLASS_WIDTH-1:0] msg_class;
    logic [5:0]             code;
  } record_t;

  typedef record_t [MAX_RECORDS-1:0] directory_t;

  // Link manager
  typedef enum logic [2:0] {
    LINK_DISABLED = 3'd0,
    LINK_LOCK     = 3'd1,
    LINK_EXCHANGE = 3'd2,
    LINK_CHECK    = 3'd3,
    LINK_UP       = 3'd4,
    LINK_RETRAIN  = 3'd5,
    LINK_FAILED   = 3'd6
  } link_state_e;

  typedef enum logic [1:0] {
    WIDTH_NONE = 2'd0,
    WIDTH_X1   = 2'd1,
    WIDTH_X2   = 2'd2,
    WIDTH_X4   = 2'd3
  } link_width_e;

  // What the transmitter puts in the flit slots
  typedef enum logic [1:0] {
    TX_MODE_OFF     = 2'd0,
    TX_MODE_FILLER  = 2'd1,
    TX_MODE_CONTROL = 2'd2,
    TX_MODE_FLITS   = 2'd3
  } tx_mode_e;

  // Active lane set: logical lane of each active lane slot, and the count
  typedef struct packed {
    link_width_e               width;
    logic [NUM_LANES-1:0][1:0] lane;
  } lane_map_t;

  // Parameter block carried in every alignment block
  typedef struct packed {
    logic [55:45]         reserved;
    logic                 session;
    logic [SEQ_WIDTH-1:0] expected_seq;
    logic [NUM_LANES-1:0] lane_good;
    logic                 ready;
    link_state_e          state;
  } param_block_t;

  typedef struct packed {
    logic [7:0]           crc;
    logic [55:45]         reserved;
    logic                 session;
    logic [SEQ_WIDTH-1:0] expected_seq;
    logic [NUM_LANES-1:0] lane_good;
    logic                 ready;
    link_state_e          state;
    logic [1:0]           lane_number;
    logic [23:0]          marker;
  } align_block_t;

  // Fatal error causes
  typedef struct packed {
    logic transmit_state;
    logic replay_stuck;
    logic receive_state;
    logic credit_overflow;
    logic row_beyond_credit;
    logic continuation_without_message;
    logic malformed_directory;
    logic bad_length;
  } fatal_cause_t;

  // Configuration from the registers
  typedef struct packed {
    logic                 link_enable;
    logic [NUM_LANES-1:0] allowed_lanes;
    logic [15:0]          replay_timeout;
    logic [15:0]          nak_retry_timeout;
    logic [9:0]           round_trip_x4;
    logic [9:0]           round_trip_x2;
    logic [9:0]           round_trip_x1;
    logic [3:0]           escalation_limit;
    logic [3:0]           lock_miss_limit;
    logic [3:0]           check_pass_count;
    logic [7:0]           pause_timeout;
    logic [23:0]          degrade_window;
    logic [15:0]          degrade_threshold;
    logic [19:0]          train_timeout;
  } um_config_t;

  // Register reset values
  localparam logic [15:0] DEFAULT_REPLAY_TIMEOUT = 16'd1024;
  localparam logic [15:0] DEFAULT_NAK_RETRY_TIMEOUT = 16'd512;
  localparam logic [9:0] DEFAULT_ROUND_TRIP_X4 = 10'd160;
  localparam logic [9:0] DEFAULT_ROUND_TRIP_X2 = 10'd208;
  localparam logic [9:0] DEFAULT_ROUND_TRIP_X1 = 10'd304;
  localparam logic [3:0] DEFAULT_ESCALATION_LIMIT = 4'd8;
  localparam logic [3:0] DEFAULT_LOCK_MISS_LIMIT = 4'd4;
  localparam logic [3:0] DEFAULT_CHECK_PASS_COUNT = 4'd4;
  localparam logic [7:0] DEFAULT_PAUSE_TIMEOUT = 8'd16;
  localparam logic [23:0] DEFAULT_DEGRADE_WINDOW = 24'd65536;
  localparam logic [15:0] DEFAULT_DEGRADE_THRESHOLD = 16'd2048;
  localparam logic [19:0] DEFAULT_TRAIN_TIMEOUT = 20'd16384;

  // Statistics events, one cycle each, to the registers. Fields are added at the top, which
  // keeps the bit offsets that the unit testbenches decode.
  typedef struct packed {
    logic [2:0]                receive_discarded;
    logic [NUM_LANES-1:0]      lane_uncorrectable;
    logic [NUM_LANES-1:0][1:0] lane_corrected;
    logic [NUM_LANES-1:0]      lane_block_error;
    logic                      flit_sent;
    logic                      flit_received;
    logic                      flit_uncorrectable;
    logic                      flit_crc_error;
    logic                      flit_duplicate;
    logic                      hold_overflow;
    logic                      nak_sent;
    logic                      goback_sent;
    logic                      replay_selective;
    logic                      replay_goback;
    logic                      replay_timeout;
    logic                      replay_escalation;
    logic                      ack_nak_ignored;
    logic                      protocol_error;
    logic                      ingress_drop;
    logic                      ingress_abort;
    logic [6:0]                retry_discarded;
    logic                      retrain;
    logic                      degrade;
    logic                      session_end;
  } um_events_t;

  // Status to the registers
  typedef struct packed {
    link_state_e          state;
    lane_map_t            tx_lanes;
    lane_map_t            rx_lanes;
    logic [NUM_LANES-1:0] lane_locked;
    logic                 lanes_reversed;
    logic [NUM_LANES-1:0] rx_lane_good;
    logic [NUM_LANES-1:0] far_lane_good;
    logic [NUM_LANES-1:0] lane_degraded;
    logic                 session;
    logic                 session_confirmed;
    fatal_cause_t         fatal_cause;
    logic [6:0]           retry_outstanding;
    logic [5:0]           hold_occupancy;
  } um_status_t;

  // Register map (byte offsets)
  localparam int unsigned APB_ADDR_WIDTH = 12;
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_LANE_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h014;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] REG_FATAL_CAUSE = 12'h01C;
  localparam logic [11:0] REG_REPLAY_TIMER = 12'h020;
  localparam logic [11:0] REG_ROUND_TRIP = 12'h024;
  localparam logic [11:0] REG_LIMITS = 12'h028;
  localparam logic [11:0] REG_DEGRADE_WINDOW = 12'h02C;
  localparam logic [11:0] REG_DEGRADE_THRESHOLD = 12'h030;
  localparam logic [11:0] REG_TRAIN_TIMEOUT = 12'h034;
  localparam logic [11:0] REG_OCCUPANCY = 12'h038;
  localparam logic [11:0] REG_LANE_CORRECTED = 12'h040;
  localparam logic [11:0] REG_LANE_BLOCK_ERRORS = 12'h050;
  localparam logic [11:0] REG_COUNTERS = 12'h060;
  localparam int unsigned NUM_COUNTERS = 20;
  localparam logic [11:0] REG_LANE_UNCORRECTABLE = 12'h0B0;
  localparam logic [11:0] REG_RECEIVE_DISCARDED = 12'h0C0;
  localparam logic [31:0] BLOCK_ID = 32'h554D4C4C;
  localparam logic [31:0] BLOCK_VERSION = 32'h0000_0009;

  // Interrupt causes
  localparam int unsigned IRQ_LINK_UP = 0;
  localparam int unsigned IRQ_LINK_DOWN = 1;
  localparam int unsigned IRQ_RETRAIN = 2;
  localparam int unsigned IRQ_DEGRADE = 3;
  localparam int unsigned IRQ_FATAL = 4;
  localparam int unsigned IRQ_FAR_RESET = 5;
  localparam int unsigned IRQ_INGRESS = 6;
  localparam int unsigned IRQ_UNCORRECTABLE = 7;
  localparam int unsigned IRQ_ESCALATION = 8;
  localparam int unsigned IRQ_PROTOCOL = 9;
  localparam int unsigned IRQ_HOLD_OVERFLOW = 10;
  localparam int unsigned NUM_IRQ_CAUSES = 11;

  // Sequence-number arithmetic, modulo 2^SEQ_WIDTH
  function automatic logic [SEQ_WIDTH-1:0] seq_distance(input logic [SEQ_WIDTH-1:0] from_seq,
                                                        input logic [SEQ_WIDTH-1:0] to_seq);
    return to_seq - from_seq;
  endfunction

  // True when to_seq is at or after from_seq in the half-range sense
  function automatic logic seq_at_or_after(input logic [SEQ_WIDTH-1:0] from_seq,
                                           input logic [SEQ_WIDTH-1:0] to_seq);
    logic [SEQ_WIDTH-1:0] distance;
    distance = to_seq - from_seq;
    return ~distance[SEQ_WIDTH-1];
  endfunction

  // Parity of every 16-bit group of a beat
  function automatic logic [BEAT_PARITY_WIDTH-1:0] beat_parity(input logic [BEAT_WIDTH-1:0] data);
    logic [BEAT_PARITY_WIDTH-1:0] parity;
    for (int unsigned g = 0; g < BEAT_PARITY_WIDTH; g++) begin
      parity[g] = ^data[g*PARITY_GROUP_WIDTH+:PARITY_GROUP_WIDTH];
    end
    return parity;
  endfunction

endpackage
