// Receive checker to hold buffer
interface um_hold_if;
  import um_pkg::*;

  // Good payload flits, one beat per cycle, slot from the sequence number
  logic                                write_valid;
  logic       [        BEAT_WIDTH-1:0] write_data;
  logic                                write_first;
  logic                                write_last;
  logic       [         SEQ_WIDTH-1:0] write_seq;
  logic       [RECORD_COUNT_WIDTH-1:0] write_record_count;
  directory_t                          write_directory;

  // Release state
  logic       [         SEQ_WIDTH-1:0] release_seq;
  logic       [        HOLD_DEPTH-1:0] slot_valid;
  logic                                release_active;
  logic                                empty;

  // Retrain keeps contiguous flits and drops those beyond a gap
  logic                                drop_beyond_gap;
  // Session end: drop beyond a gap, drain, then restart numbering at zero
  logic                                session_restart;

  modport rx_check(
      output write_valid,
      output write_data,
      output write_first,
      output write_last,
      output write_seq,
      output write_record_count,
      output write_directory,
      input release_seq,
      input slot_valid,
      input release_active,
      input empty,
      output drop_beyond_gap,
      output session_restart
  );
  modport hold(
      input write_valid,
      input write_data,
      input write_first,
      input write_last,
      input write_seq,
      input write_record_count,
      input write_directory,
      output release_seq,
      output slot_valid,
      output release_active,
      output empty,
      input drop_beyond_gap,
      input session_restart
  );
endinterface
