// Link control received in good idle and payload flits
interface um_rx_lc_if;
  import um_pkg::*;

  logic       valid;
  link_ctrl_t link_ctrl;

  modport rx_check(output valid, output link_ctrl);
  modport replay(input valid, input link_ctrl);
  modport credit(input valid, input link_ctrl);
endinterface
