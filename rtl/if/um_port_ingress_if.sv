// Core side of the four ingress crossings, towards the packer's port registers
interface um_port_ingress_if;
  import um_pkg::*;

  // Beats out of the crossing FIFOs, one port per class
  logic [NUM_CLASSES-1:0]                        tvalid;
  logic [NUM_CLASSES-1:0]                        tready;
  logic [NUM_CLASSES-1:0][       BEAT_WIDTH-1:0] tdata;
  logic [NUM_CLASSES-1:0][       KEEP_WIDTH-1:0] tkeep;
  logic [NUM_CLASSES-1:0]                        tlast;
  // Parity of each 16-bit group of tdata, formed on the port side
  logic [NUM_CLASSES-1:0][BEAT_PARITY_WIDTH-1:0] parity;

  // Status per port
  logic [NUM_CLASSES-1:0]                        fault;
  logic [NUM_CLASSES-1:0]                        pending;
  logic [NUM_CLASSES-1:0]                        port_reset;

  // Session confirmed, one level for every port
  logic                                          session;

  modport crossing(
      output tvalid,
      input tready,
      output tdata,
      output tkeep,
      output tlast,
      output parity,
      output fault,
      output pending,
      output port_reset,
      input session
  );
  modport packer(
      input tvalid,
      output tready,
      input tdata,
      input tkeep,
      input tlast,
      input parity,
      input fault,
      input pending,
      input port_reset,
      output session
  );
endinterface
