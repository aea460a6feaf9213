// One soft buffer: three sub-blocks of 16 banks, 8-bit entries. Entry y = 0
// of sub-block 2 is kept in a register beside the banks.
module tf_rr_buffer (
    input            clk,
    input            rst_n,
    input  [ 48-1:0] read_enable,
    input  [480-1:0] read_address,
    output [384-1:0] read_data,
    input  [ 48-1:0] write_enable,
    input  [480-1:0] write_address,
    input  [384-1:0] write_data,
    input            special_write,
    input  [    7:0] special_write_data,
    output [    7:0] special_data
);

  localparam BANKS = 48;
  localparam BANK_DEPTH = 562;
  localparam ADDRESS_WIDTH = 10;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      tf_ram_1r1w #(
          .WIDTH     (8),
          .DEPTH     (BANK_DEPTH),
          .ADDR_WIDTH(ADDRESS_WIDTH)
      ) u_bank (
          .clk          (clk),
          .rst_n        (rst_n),
          .write_enable (write_enable[bank]),
          .write_address(write_address[ADDRESS_WIDTH*bank+:ADDRESS_WIDTH]),
          .write_data   (write_data[8*bank+:8]),
          .read_enable  (read_enable[bank]),
          .read_address (read_address[ADDRESS_WIDTH*bank+:ADDRESS_WIDTH]),
          .read_data    (read_data[8*bank+:8])
      );
    end
  endgenerate

  // wrapped entry of sub-block 2
  reg [7:0] buffer_special;

  always @(posedge clk) begin
    if (special_write) begin
      buffer_special <= special_write_data;
    end
  end

  assign special_data = buffer_special;

endmodule
