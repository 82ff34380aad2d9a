// Four AXI4-Stream message ports, one per class
interface um_axis_bank_if;
  import um_pkg::*;

  logic [NUM_CLASSES-1:0]                 tvalid;
  logic [NUM_CLASSES-1:0]                 tready;
  logic [NUM_CLASSES-1:0][BEAT_WIDTH-1:0] tdata;
  logic [NUM_CLASSES-1:0][KEEP_WIDTH-1:0] tkeep;
  logic [NUM_CLASSES-1:0]                 tlast;

  modport source(output tvalid, output tdata, output tkeep, output tlast, input tready);
  modport sink(input tvalid, input tdata, input tkeep, input tlast, output tready);
endinterface
