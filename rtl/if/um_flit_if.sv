// Complete payload flits from the packer, eight beats back to back
interface um_flit_if;
  import um_pkg::*;

  logic                         valid;
  logic                         ready;
  logic [       BEAT_WIDTH-1:0] data;
  logic [BEAT_PARITY_WIDTH-1:0] parity;
  logic                         last;

  modport source(output valid, output data, output parity, output last, input ready);
  modport sink(input valid, input data, input parity, input last, output ready);
endinterface
