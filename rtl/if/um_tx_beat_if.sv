// Framed flit beats from the sequencer to the FEC encoder
interface um_tx_beat_if;
  import um_pkg::*;

  logic                  valid;
  logic                  ready;
  logic [BEAT_WIDTH-1:0] data;
  logic                  first;
  logic                  last;

  modport source(output valid, output data, output first, output last, input ready);
  modport sink(input valid, input data, input first, input last, output ready);
endinterface
