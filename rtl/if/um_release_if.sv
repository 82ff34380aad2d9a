// In-order payload flits from the hold buffer to the unpacker
interface um_release_if;
  import um_pkg::*;

  logic                                valid;
  logic                                ready;
  logic       [        BEAT_WIDTH-1:0] data;
  logic                                first;
  logic                                last;
  // Sideband, valid with the first beat
  logic       [RECORD_COUNT_WIDTH-1:0] record_count;
  directory_t                          directory;

  modport source(
      output valid,
      input ready,
      output data,
      output first,
      output last,
      output record_count,
      output directory
  );
  modport sink(
      input valid,
      output ready,
      input data,
      input first,
      input last,
      input record_count,
      input directory
  );
endinterface
