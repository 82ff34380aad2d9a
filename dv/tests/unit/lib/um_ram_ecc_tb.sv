// Test wrapper for the ECC RAM wrappers, each shape at both read stages on shared inputs
module um_ram_ecc_tb #(
    parameter  int unsigned WIDTH_2P  = 256,
    parameter  int unsigned WIDTH_1P  = 512,
    localparam int unsigned GROUPS_2P = WIDTH_2P / 64,
    localparam int unsigned GROUPS_1P = WIDTH_1P / 64
) (
    input  logic                 clk,
    input  logic                 ram_2p_write_enable,
    input  logic [          7:0] ram_2p_write_address,
    input  logic [ WIDTH_2P-1:0] ram_2p_write_data,
    input  logic [ WIDTH_2P-1:0] ram_2p_write_mask,
    input  logic                 ram_2p_read_enable,
    input  logic [          7:0] ram_2p_read_address,
    output logic [ WIDTH_2P-1:0] ram_2p_read_data_0,
    output logic [GROUPS_2P-1:0] ram_2p_corrected_0,
    output logic [GROUPS_2P-1:0] ram_2p_uncorrectable_0,
    output logic [ WIDTH_2P-1:0] ram_2p_read_data_1,
    output logic [GROUPS_2P-1:0] ram_2p_corrected_1,
    output logic [GROUPS_2P-1:0] ram_2p_uncorrectable_1,
    input  logic                 ram_1p_enable,
    input  logic                 ram_1p_write_enable,
    input  logic [          7:0] ram_1p_address,
    input  logic [ WIDTH_1P-1:0] ram_1p_write_data,
    input  logic [ WIDTH_1P-1:0] ram_1p_write_mask,
    output logic [ WIDTH_1P-1:0] ram_1p_read_data_0,
    output logic [GROUPS_1P-1:0] ram_1p_corrected_0,
    output logic [GROUPS_1P-1:0] ram_1p_uncorrectable_0,
    output logic [ WIDTH_1P-1:0] ram_1p_read_data_1,
    output logic [GROUPS_1P-1:0] ram_1p_corrected_1,
    output logic [GROUPS_1P-1:0] ram_1p_uncorrectable_1
);

  um_ram_2p_ecc #(
      .WORDS(256),
      .WIDTH(WIDTH_2P),
      .READ_STAGE(0)
  ) u_ram_2p_0 (
      .clk,
      .write_enable(ram_2p_write_enable),
      .write_address(ram_2p_write_address),
      .write_data(ram_2p_write_data),
      .write_mask(ram_2p_write_mask),
      .read_enable(ram_2p_read_enable),
      .read_address(ram_2p_read_address),
      .read_data(ram_2p_read_data_0),
      .read_corrected(ram_2p_corrected_0),
      .read_uncorrectable(ram_2p_uncorrectable_0)
  );

  um_ram_2p_ecc #(
      .WORDS(256),
      .WIDTH(WIDTH_2P),
      .READ_STAGE(1)
  ) u_ram_2p_1 (
      .clk,
      .write_enable(ram_2p_write_enable),
      .write_address(ram_2p_write_address),
      .write_data(ram_2p_write_data),
      .write_mask(ram_2p_write_mask),
      .read_enable(ram_2p_read_enable),
      .read_address(ram_2p_read_address),
      .read_data(ram_2p_read_data_1),
      .read_corrected(ram_2p_corrected_1),
      .read_uncorrectable(ram_2p_uncorrectable_1)
  );

  um_ram_1p_ecc #(
      .WORDS(256),
      .WIDTH(WIDTH_1P),
      .READ_STAGE(0)
  ) u_ram_1p_0 (
      .clk,
      .enable(ram_1p_enable),
      .write_enable(ram_1p_write_enable),
      .address(ram_1p_address),
      .write_data(ram_1p_write_data),
      .write_mask(ram_1p_write_mask),
      .read_data(ram_1p_read_data_0),
      .read_corrected(ram_1p_corrected_0),
      .read_uncorrectable(ram_1p_uncorrectable_0)
  );

  um_ram_1p_ecc #(
      .WORDS(256),
      .WIDTH(WIDTH_1P),
      .READ_STAGE(1)
  ) u_ram_1p_1 (
      .clk,
      .enable(ram_1p_enable),
      .write_enable(ram_1p_write_enable),
      .address(ram_1p_address),
      .write_data(ram_1p_write_data),
      .write_mask(ram_1p_write_mask),
      .read_data(ram_1p_read_data_1),
      .read_corrected(ram_1p_corrected_1),
      .read_uncorrectable(ram_1p_uncorrectable_1)
  );

endmodule
