// Registered reset of each unit and the port gate that covers its delay
module um_reset_tree #(
    parameter int unsigned UNITS = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    output logic [UNITS-1:0] unit_rst_n,
    output logic             ports_open
);

  // rst_n comes in with the port input delay, so it drives one flop here and
  // each unit's reset net starts at a flop of its own with a whole period.
  logic block_rst_n;
  logic ports_open_q;

  // Port gate
  // The gate is a flop, so rst_n reaches no output port. It closes the cycle
  // after rst_n is first seen low, which is a cycle before the units enter
  // reset, and opens in the cycle the units leave it.
  always_ff @(posedge clk) begin
    block_rst_n  <= rst_n;
    ports_open_q <= rst_n & block_rst_n;
  end

  assign ports_open = ports_open_q;

  // One flop per unit
  // The keep stops synthesis from merging the copies back into one flop.
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    logic unit_rst_q;

    (* keep *)
    always_ff @(posedge clk) begin
      unit_rst_q <= block_rst_n;
    end

    assign unit_rst_n[unit] = unit_rst_q;
  end

endmodule
