// Test wrapper for the RAM, synchronizer, reset and vote wrappers
module um_lib_tb (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         ram_1p_enable,
    input  logic         ram_1p_write_enable,
    input  logic [  7:0] ram_1p_address,
    input  logic [127:0] ram_1p_write_data,
    input  logic [127:0] ram_1p_write_mask,
    output logic [127:0] ram_1p_read_data,
    input  logic         ram_2p_write_enable,
    input  logic [  7:0] ram_2p_write_address,
    input  logic [ 63:0] ram_2p_write_data,
    input  logic [ 63:0] ram_2p_write_mask,
    input  logic         ram_2p_read_enable,
    input  logic [  7:0] ram_2p_read_address,
    output logic [ 63:0] ram_2p_read_data,
    input  logic [  2:0] sync_in,
    output logic [  2:0] sync_out,
    output logic [  2:0] unit_rst_n,
    output logic         ports_open,
    input  logic         vote_load,
    input  logic [  7:0] vote_d,
    output logic [  7:0] vote_q
);

  um_ram_1p #(
      .WORDS(256),
      .WIDTH(128)
  ) u_ram_1p (
      .clk,
      .enable(ram_1p_enable),
      .write_enable(ram_1p_write_enable),
      .address(ram_1p_address),
      .write_data(ram_1p_write_data),
      .write_mask(ram_1p_write_mask),
      .read_data(ram_1p_read_data)
  );

  um_ram_2p #(
      .WORDS(256),
      .WIDTH(64)
  ) u_ram_2p (
      .clk,
      .write_enable(ram_2p_write_enable),
      .write_address(ram_2p_write_address),
      .write_data(ram_2p_write_data),
      .write_mask(ram_2p_write_mask),
      .read_enable(ram_2p_read_enable),
      .read_address(ram_2p_read_address),
      .read_data(ram_2p_read_data)
  );

  um_sync #(
      .WIDTH(3),
      .RESET_VALUE(3'b101)
  ) u_sync (
      .clk,
      .rst_n,
      .async_in(sync_in),
      .sync_out
  );

  um_reset_tree #(
      .UNITS(3)
  ) u_reset_tree (
      .clk,
      .rst_n,
      .unit_rst_n,
      .ports_open
  );

  um_vote_reg #(
      .WIDTH(8),
      .RESET_VALUE(8'h5A)
  ) u_vote_reg (
      .clk,
      .rst_n,
      .load(vote_load),
      .d(vote_d),
      .q(vote_q)
  );

endmodule
