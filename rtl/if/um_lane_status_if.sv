// Receive lane aligner to link manager
interface um_lane_status_if;
  import um_pkg::*;

  // Per physical lane
  logic         [NUM_LANES-1:0]      lane_locked;
  logic         [NUM_LANES-1:0][1:0] lane_number;
  logic                              reversed;

  // Per logical lane: locked, signal detect and receive valid, in the chosen order
  logic         [NUM_LANES-1:0]      lane_good;
  logic         [NUM_LANES-1:0]      block_error;

  // Far end's parameter block from one block period, CRC-8 checked
  logic                              param_valid;
  param_block_t                      param;

  modport aligner(
      output lane_locked,
      output lane_number,
      output reversed,
      output lane_good,
      output block_error,
      output param_valid,
      output param
  );
  modport manager(
      input lane_locked,
      input lane_number,
      input reversed,
      input lane_good,
      input block_error,
      input param_valid,
      input param
  );
endinterface
