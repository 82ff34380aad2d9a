// Sequencer to retry buffer and replay controller
interface um_retry_if;
  import um_pkg::*;

  // Transmit window
  logic [ SEQ_WIDTH-1:0] next_seq;
  logic                  full;

  // New payload flit written beat by beat
  logic                  write_valid;
  logic [BEAT_WIDTH-1:0] write_data;
  logic                  write_first;
  logic                  write_last;

  // CRC of that flit, three cycles after its last beat
  logic                  write_crc_valid;
  logic [          63:0] write_crc;

  // Replay offered at the next flit boundary
  logic                  replay_pending;
  logic [ SEQ_WIDTH-1:0] replay_seq;
  logic                  replay_start;
  logic                  replay_beat_valid;
  logic                  replay_beat_ready;
  logic [BEAT_WIDTH-1:0] replay_beat_data;
  logic                  replay_beat_last;

  modport sequencer(
      input next_seq,
      input full,
      output write_valid,
      output write_data,
      output write_first,
      output write_last,
      output write_crc_valid,
      output write_crc,
      input replay_pending,
      input replay_seq,
      output replay_start,
      input replay_beat_valid,
      output replay_beat_ready,
      input replay_beat_data,
      input replay_beat_last
  );
  modport replay(
      output next_seq,
      output full,
      input write_valid,
      input write_data,
      input write_first,
      input write_last,
      input write_crc_valid,
      input write_crc,
      output replay_pending,
      output replay_seq,
      input replay_start,
      output replay_beat_valid,
      input replay_beat_ready,
      output replay_beat_data,
      output replay_beat_last
  );
endinterface
