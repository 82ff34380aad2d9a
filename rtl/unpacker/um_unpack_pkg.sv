// Types shared by the message unpacker's submodules
package um_unpack_pkg;
  import um_pkg::*;

  // Rows and words of the receive message buffer
  localparam int unsigned ROW_WIDTH = ROW_DWORDS * 32;
  localparam int unsigned ROWS_PER_WORD = 2;
  localparam int unsigned WORD_WIDTH = ROWS_PER_WORD * ROW_WIDTH;
  localparam int unsigned BUFFER_WORDS = NUM_CLASSES * ROWS_PER_CLASS / ROWS_PER_WORD;
  localparam int unsigned BUFFER_ADDRESS_WIDTH = $clog2(BUFFER_WORDS);
  localparam int unsigned CLASS_WORD_WIDTH = $clog2(ROWS_PER_CLASS / ROWS_PER_WORD);
  // Row pointers carry one wrap bit above the row index
  localparam int unsigned ROW_POINTER_WIDTH = $clog2(ROWS_PER_CLASS) + 1;
  localparam int unsigned MESSAGE_LENGTH_WIDTH = $clog2(MAX_MESSAGE_DWORDS) + 1;
  localparam int unsigned SLOT_WIDTH = $clog2(ROW_DWORDS);
  localparam int unsigned PIECE_LENGTH_WIDTH = SLOT_WIDTH + 1;
  localparam int unsigned MAX_SEGMENTS = MAX_RECORDS + 1;
  localparam int unsigned SEGMENT_INDEX_WIDTH = $clog2(MAX_SEGMENTS);
  // Window position: flit dword d sits at window position d + 2 (beat 3 bits, slot 3 bits)
  localparam int unsigned WINDOW_POSITION_WIDTH = BEAT_INDEX_WIDTH + SLOT_WIDTH;
  localparam int unsigned WINDOW_OFFSET = 2;
  // Released flits counted modulo 4, so a word can be matched with its flit's verdict
  localparam int unsigned FLIT_TAG_WIDTH = 2;
  // Data parity, one even-parity bit per 16-bit group as on the transmit side
  localparam int unsigned DWORD_PARITY_WIDTH = 32 / PARITY_GROUP_WIDTH;
  localparam int unsigned ROW_PARITY_WIDTH = ROW_WIDTH / PARITY_GROUP_WIDTH;

  // How a segment, or the piece of it in one window, is closed
  typedef enum logic [1:0] {
    CLOSE_NONE  = 2'd0,
    CLOSE_END   = 2'd1,
    CLOSE_PAUSE = 2'd2,
    CLOSE_ABORT = 2'd3
  } close_e;

  typedef struct packed {
    logic                             discard;
    close_e                           close;
    logic [CLASS_WIDTH-1:0]           msg_class;
    logic [WINDOW_POSITION_WIDTH-1:0] last_position;
  } segment_t;

  // Decoded directory of one payload flit
  typedef struct packed {
    logic                             malformed;
    logic                             no_message;
    logic [WINDOW_POSITION_WIDTH-1:0] data_end;
    segment_t [MAX_SEGMENTS-1:0]      segments;
  } flit_plan_t;

  // Run of dwords of one segment inside one window
  typedef struct packed {
    logic                          valid;
    logic [CLASS_WIDTH-1:0]        msg_class;
    logic [SLOT_WIDTH-1:0]         first_slot;
    logic [PIECE_LENGTH_WIDTH-1:0] length;
    close_e                        close;
  } piece_t;

  typedef struct packed {
    logic                  last;
    logic [SLOT_WIDTH-1:0] dwords;
  } row_meta_t;

  // One masked word write of the receive message buffer
  typedef struct packed {
    logic [CLASS_WIDTH-1:0]                         msg_class;
    logic [CLASS_WORD_WIDTH-1:0]                    word;
    logic [ROWS_PER_WORD-1:0]                       mask;
    row_meta_t [ROWS_PER_WORD-1:0]                  meta;
    logic                                           commit;
    logic [ROW_POINTER_WIDTH-1:0]                   commit_pointer;
    logic [FLIT_TAG_WIDTH-1:0]                      flit_tag;
    logic [ROWS_PER_WORD-1:0][ROW_WIDTH-1:0]        data;
    // Parity of the data groups and one bit over every field above data
    logic [ROWS_PER_WORD-1:0][ROW_PARITY_WIDTH-1:0] data_parity;
    logic                                           field_parity;
  } word_write_t;

  // One row as an output presents it
  typedef struct packed {
    row_meta_t            meta;
    logic [ROW_WIDTH-1:0] data;
  } egress_row_t;

  // Output FIFO rows: SECDED check bits per 64-bit group of data, and a (8,4) extended Hamming
  // code over the metadata
  localparam int unsigned ROW_GROUPS = ROW_WIDTH / um_secded_pkg::SECDED_DATA_WIDTH;
  localparam int unsigned ROW_CHECK_WIDTH = ROW_GROUPS * um_secded_pkg::SECDED_CHECK_WIDTH;
  localparam int unsigned META_CHECK_WIDTH = 4;
  localparam logic [META_CHECK_WIDTH-1:0] META_COLUMNS[$bits(
row_meta_t
)] = '{4'h7, 4'hB, 4'hD, 4'hE};
  // A poisoned row has this pattern added to the check bits of every group. Its weight is odd
  // and it is no column of the code, so the group stays uncorrectable after one more upset.
  localparam logic [um_secded_pkg::SECDED_CHECK_WIDTH-1:0] POISON_CHECK = 8'h7F;

  typedef struct packed {
    row_meta_t                   meta;
    logic [META_CHECK_WIDTH-1:0] meta_check;
    logic [ROW_WIDTH-1:0]        data;
    logic [ROW_CHECK_WIDTH-1:0]  data_check;
  } coded_row_t;

  function automatic logic [ROW_PARITY_WIDTH-1:0] row_parity(logic [ROW_WIDTH-1:0] data);
    logic [ROW_PARITY_WIDTH-1:0] parity;
    for (int group = 0; group < ROW_PARITY_WIDTH; group++) begin
      parity[group] = ^data[group*PARITY_GROUP_WIDTH+:PARITY_GROUP_WIDTH];
    end
    return parity;
  endfunction

  // A word write with its field parity set
  function automatic word_write_t sealed(word_write_t entry);
    word_write_t result;
    result = entry;
    result.field_parity = ^{
      entry.msg_class,
      entry.word,
      entry.mask,
      entry.meta,
      entry.commit,
      entry.commit_pointer,
      entry.flit_tag
    };
    return result;
  endfunction

  // Rows of a write whose data or fields fail their parity. A row left out of the mask is not
  // written and may carry staging never filled since reset, so only masked rows count.
  function automatic logic word_write_fault(word_write_t entry);
    logic fault;
    fault = sealed(entry).field_parity != entry.field_parity;
    for (int half = 0; half < ROWS_PER_WORD; half++) begin
      fault |= entry.mask[half] && row_parity(entry.data[half]) != entry.data_parity[half];
    end
    return fault;
  endfunction

  function automatic logic [META_CHECK_WIDTH-1:0] meta_check_bits(row_meta_t meta);
    logic [META_CHECK_WIDTH-1:0] check;
    check = '0;
    for (int bit_index = 0; bit_index < $bits(row_meta_t); bit_index++) begin
      if (meta[bit_index]) begin
        check ^= META_COLUMNS[bit_index];
      end
    end
    return check;
  endfunction

endpackage
