// Interrupt cause bits, write one to clear, and the level interrupt, all voted
module um_irq #(
    parameter int unsigned CAUSES = 11
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [CAUSES-1:0] set,
    input  logic [CAUSES-1:0] clear,
    input  logic              enable_write,
    input  logic [CAUSES-1:0] enable_mask,
    input  logic [CAUSES-1:0] enable_data,
    output logic [CAUSES-1:0] status,
    output logic [CAUSES-1:0] enable,
    output logic              irq
);

  // A cause that sets in the cycle of its clear stays set
  um_vote_reg #(
      .WIDTH(CAUSES),
      .RESET_VALUE('0)
  ) u_status (
      .clk,
      .rst_n,
      .load(1'b1),
      .d((status & ~clear) | set),
      .q(status)
  );

  // Enable mask in three copies
  um_vote_reg #(
      .WIDTH(CAUSES),
      .RESET_VALUE('0)
  ) u_enable (
      .clk,
      .rst_n,
      .load(enable_write),
      .d((enable & ~enable_mask) | (enable_data & enable_mask)),
      .q(enable)
  );

  // Gated by reset so that irq is low from the first cycle of reset
  assign irq = rst_n && |(status & enable);

endmodule
