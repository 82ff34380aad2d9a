// Link control to send, chosen by the receive checker
interface um_tx_lc_if;
  import um_pkg::*;

  // Always a legal choice while flits are sent: a pending NAK or the current ACK
  lc_kind_e                 kind;
  logic     [SEQ_WIDTH-1:0] seq;
  // Pulses in the cycle after the choice was merged into beat 0 of an idle or payload flit
  logic                     taken;

  modport rx_check(output kind, output seq, input taken);
  modport sequencer(input kind, input seq, output taken);
endinterface
