// Soft buffer of nine banks per stream, bank b of stream s at 9 s + b
module tf_rr_buffer (
    input              clk,
    input              rst_n,
    input  [   27-1:0] read_enable,
    input  [ 27*7-1:0] read_address,
    output [27*64-1:0] read_data,
    input  [   27-1:0] write_enable,
    input  [ 27*7-1:0] write_address,
    input  [27*64-1:0] write_data
);

  localparam BANKS = 27;
  localparam WORD_WIDTH = 64;
  localparam BANK_DEPTH = 128;
  localparam ADDRESS_WIDTH = 7;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      tf_ram_1r1w #(
          .WIDTH     (WORD_WIDTH),
          .DEPTH     (BANK_DEPTH),
          .ADDR_WIDTH(ADDRESS_WIDTH)
      ) u_bank (
          .clk          (clk),
          .rst_n        (rst_n),
          .write_enable (write_enable[bank]),
          .write_address(write_address[ADDRESS_WIDTH*bank+:ADDRESS_WIDTH]),
          .write_data   (write_data[WORD_WIDTH*bank+:WORD_WIDTH]),
          .read_enable  (read_enable[bank]),
          .read_address (read_address[ADDRESS_WIDTH*bank+:ADDRESS_WIDTH]),
          .read_data    (read_data[WORD_WIDTH*bank+:WORD_WIDTH])
      );
    end
  endgenerate

endmodule
