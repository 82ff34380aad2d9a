// Holds a bound checker's assertions off until the first reset
module um_reset_seen (
    input  logic clk,
    input  logic rst_n,
    output logic reset_seen,
    output logic checking
);

  // The flag starts from its declared zero, which --x-initial unique leaves alone, because
  // the simulator can clock the design at time zero before the testbench drives rst_n.
  /* verilator lint_off PROCASSINIT */
  logic seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= 1'b1;
    end
  end

  assign reset_seen = seen;
  assign checking   = rst_n && seen;

  // A run without a reset has checked nothing
  final begin
    if (!seen) begin
      $error("no reset seen, so no check ran");
    end
  end

endmodule
