// Receive checker to link manager
interface um_rx_status_if;
  import um_pkg::*;

  logic                      good_control;
  logic                      good_traffic;
  logic                      bad_flit;
  logic [SEQ_WIDTH-1:0]      expected_seq;
  // Corrected bytes per logical lane in flits that passed the CRC
  logic                      corrected_valid;
  logic [NUM_LANES-1:0][1:0] lane_corrected;

  modport rx_check(
      output good_control,
      output good_traffic,
      output bad_flit,
      output expected_seq,
      output corrected_valid,
      output lane_corrected
  );
  modport manager(
      input good_control,
      input good_traffic,
      input bad_flit,
      input expected_seq,
      input corrected_valid,
      input lane_corrected
  );
endinterface
