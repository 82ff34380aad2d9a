// Types shared by the message packer's submodules
package um_packer_pkg;
  import um_pkg::*;

  localparam int unsigned DWORD_WIDTH = 32;
  localparam int unsigned DWORD_COUNT_WIDTH = $clog2(BEAT_DWORDS) + 1;
  localparam int unsigned DWORD_OFFSET_WIDTH = $clog2(BEAT_DWORDS);
  // Two beats can be placed in one cycle: the tail of one piece and the head of the next
  localparam int unsigned WINDOW_DWORDS = 2 * BEAT_DWORDS;
  localparam int unsigned WINDOW_COUNT_WIDTH = $clog2(WINDOW_DWORDS) + 1;
  localparam int unsigned POSITION_WIDTH = DWORD_INDEX_WIDTH;
  // Records written in one cycle: pause, position, abort, position at most
  localparam int unsigned RECORDS_PER_CYCLE = 4;
  // A segment starts only while three records stay free (abort, position, pad)
  localparam int unsigned SEGMENT_START_RECORDS = MAX_RECORDS - 3;

  // Annotated beat in a class's skid buffer
  typedef struct packed {
    logic                         last;
    logic                         aborted;
    logic [DWORD_COUNT_WIDTH-1:0] dwords;
  } beat_info_t;

  // One cycle of framing work, executed by the flit buffer a cycle later
  typedef struct packed {
    logic                            valid;
    logic                            buffer;
    // Window: piece 0 from a skid head at an offset, then piece 1 from offset 0, which is the
    // first class's entry 1 when second_entry is set and the head of second_class otherwise
    logic [CLASS_WIDTH-1:0]          first_class;
    logic [DWORD_OFFSET_WIDTH-1:0]   first_offset;
    logic [DWORD_COUNT_WIDTH-1:0]    first_dwords;
    logic [CLASS_WIDTH-1:0]          second_class;
    logic                            second_entry;
    logic [POSITION_WIDTH-1:0]       write_start;
    logic [WINDOW_COUNT_WIDTH-1:0]   write_dwords;
    // Records at consecutive indices from record_base
    logic [RECORD_COUNT_WIDTH-1:0]   record_base;
    logic [2:0]                      record_count;
    record_t [RECORDS_PER_CYCLE-1:0] records;
    // Class of the position record that opened the segment placed now
    logic                            patch;
    logic [RECORD_COUNT_WIDTH-1:0]   patch_index;
    logic [CLASS_WIDTH-1:0]          patch_class;
    // Message ended (not aborted) in this cycle
    logic                            message_end;
    logic                            close;
    logic [RECORD_COUNT_WIDTH-1:0]   close_records;
    logic [POSITION_WIDTH-1:0]       close_data_end;
  } plan_t;

  // Exclusive end of the data area with the given record count
  function automatic logic [POSITION_WIDTH:0] area_end(input logic [RECORD_COUNT_WIDTH+1:0] count);
    logic [RECORD_COUNT_WIDTH+1:0] directory_dwords;
    directory_dwords = (count + 3) >> 2;
    return (POSITION_WIDTH + 1)'(PAYLOAD_DWORDS) - (POSITION_WIDTH + 1)'(directory_dwords);
  endfunction

endpackage
