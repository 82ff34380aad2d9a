// Transmit credit from the credit manager, grant counters to the sequencer
interface um_credit_if;
  import um_pkg::*;

  // Rows the far receiver can still take, per class
  logic             [NUM_CLASSES-1:0][ROW_COUNT_WIDTH-1:0] rows_available;
  // One row consumed per accepted input beat
  logic             [NUM_CLASSES-1:0]                      row_consume;
  // Cumulative grant counters carried in outgoing link control
  credit_counters_t                                        grant_counter;

  modport manager(output rows_available, output grant_counter, input row_consume);
  modport packer(input rows_available, output row_consume);
  modport sequencer(input grant_counter);
endinterface
