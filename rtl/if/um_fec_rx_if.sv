// FEC decoder to receive checker: raw tap, per-flit result, corrected beats
interface um_fec_rx_if;
  import um_pkg::*;

  // Raw beats as received, for the CRC
  logic                                               raw_valid;
  logic       [                  BEAT_WIDTH-1:0]      raw_data;
  logic                                               raw_first;
  logic                                               raw_last;

  // Decode result, once per flit after its raw last beat
  logic                                               result_valid;
  logic       [               FEC_CODEWORDS-1:0]      result_fixed;
  logic       [               FEC_CODEWORDS-1:0][7:0] result_position;
  logic       [               FEC_CODEWORDS-1:0][7:0] result_value;
  logic                                               result_uncorrectable;
  logic       [                   NUM_LANES-1:0][1:0] result_lane_corrected;
  logic       [HEADER_BYTES+LINK_CTRL_BYTES-1:0][7:0] result_header;
  directory_t                                         result_directory;

  // Corrected beats of the flit whose result came last
  logic                                               beat_valid;
  logic                                               beat_ready;
  logic       [                  BEAT_WIDTH-1:0]      beat_data;
  logic                                               beat_first;
  logic                                               beat_last;

  modport decoder(
      output raw_valid,
      output raw_data,
      output raw_first,
      output raw_last,
      output result_valid,
      output result_fixed,
      output result_position,
      output result_value,
      output result_uncorrectable,
      output result_lane_corrected,
      output result_header,
      output result_directory,
      output beat_valid,
      input beat_ready,
      output beat_data,
      output beat_first,
      output beat_last
  );
  modport rx_check(
      input raw_valid,
      input raw_data,
      input raw_first,
      input raw_last,
      input result_valid,
      input result_fixed,
      input result_position,
      input result_value,
      input result_uncorrectable,
      input result_lane_corrected,
      input result_header,
      input result_directory,
      input beat_valid,
      output beat_ready,
      input beat_data,
      input beat_first,
      input beat_last
  );
endinterface
