// Holds a bound checker's assertions off until its unit has had a reset of two cycles
module um_reset_seen (
    input  logic clk,
    input  logic rst_n,
    output logic reset_seen,
    output logic checking
);

  // Both flags start from their declared zero, which --x-initial unique leaves alone, because
  // the simulator can clock the design at time zero before the testbench drives rst_n.
  /* verilator lint_off PROCASSINIT */
  logic low_before = 1'b0;
  logic seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  // Edges at 0 ps are not counted. Verilator gives every instance its own copy of clk with a
  // random start, so the first settle can clock this flop and not the reset tree, and a random
  // low unit reset would then count twice. A formal trace has no such edge.
  function automatic logic counted_edge();
`ifdef UM_FORMAL
    return 1'b1;
`else
    return $realtime > 0.0;
`endif
  endfunction

  // Arm at the second low edge in a row, not the first. The two reset tree flops in front of a
  // unit can start as low then high, which resets the unit for one edge and lets it run for a
  // cycle beside neighbours that still hold random state. A top-level rst_n that is low for two
  // edges always reaches the unit as two low edges in a row.
  always_ff @(posedge clk) begin
    if (counted_edge()) begin
      low_before <= !rst_n;
      if (!rst_n && low_before) begin
        seen <= 1'b1;
      end
    end
  end

  assign reset_seen = seen;
  assign checking   = rst_n && seen;

  // A run without such a reset has checked nothing
  final begin
    if (!seen) begin
      $error("no reset of two cycles seen, so no check ran");
    end
  end

endmodule
