// Core side of the four egress crossings, from the receive message buffer
interface um_port_egress_if;
  import um_pkg::*;
  import um_unpack_pkg::*;

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = 4;
  localparam int unsigned BANK_COUNT_WIDTH = $clog2(BANK_DEPTH) + 1;

  // Rows landed into the banks, row r of a class into bank r mod 2
  logic       [NUM_CLASSES-1:0][BANKS-1:0]                       bank_write;
  coded_row_t [NUM_CLASSES-1:0][BANKS-1:0]                       bank_row;
  logic       [NUM_CLASSES-1:0][BANKS-1:0][BANK_COUNT_WIDTH-1:0] bank_free;

  // Status per port
  logic       [NUM_CLASSES-1:0]                                  run;
  logic       [NUM_CLASSES-1:0]                                  pending;
  logic       [NUM_CLASSES-1:0]                                  stopped;
  logic       [NUM_CLASSES-1:0]                                  drop;
  logic       [NUM_CLASSES-1:0]                                  port_reset;

  modport crossing(
      input bank_write,
      input bank_row,
      output bank_free,
      output run,
      output pending,
      output stopped,
      output drop,
      output port_reset
  );
  modport buffer(
      output bank_write,
      output bank_row,
      input bank_free,
      input run,
      input pending,
      input stopped,
      input drop,
      input port_reset
  );
endinterface
