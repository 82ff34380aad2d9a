// Assertions on the ECC RAM wrappers: write masks uniform within each 64-bit group
module um_ram_ecc_checker #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned GROUP_WIDTH = 64
) (
    input logic             clk,
    input logic             write,
    input logic [WIDTH-1:0] write_mask
);

  localparam int unsigned GROUPS = WIDTH / GROUP_WIDTH;

  logic [GROUPS-1:0] group_uniform;

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      group_uniform[group] = write_mask[group*GROUP_WIDTH+:GROUP_WIDTH] == '0
          || write_mask[group*GROUP_WIDTH+:GROUP_WIDTH] == '1;
    end
  end

  // A partial group write would leave the group's check bits stale
  a_mask_uniform :
  assert property (@(posedge clk) write |-> &group_uniform);

endmodule

bind um_ram_2p_ecc um_ram_ecc_checker #(
    .WIDTH(WIDTH)
) u_checker (
    .clk,
    .write(write_enable),
    .write_mask
);

bind um_ram_1p_ecc um_ram_ecc_checker #(
    .WIDTH(WIDTH)
) u_checker (
    .clk,
    .write(enable && write_enable),
    .write_mask
);
