// Aligned, descrambled receive beats framed into flits
interface um_rx_beat_if;
  import um_pkg::*;

  logic                  valid;
  logic [BEAT_WIDTH-1:0] data;
  logic                  first;
  logic                  last;

  modport source(output valid, output data, output first, output last);
  modport sink(input valid, input data, input first, input last);
endinterface
