// Access rules for tf_ram_1rw
module tf_ram_1rw_chk #(
    parameter WIDTH = 8,
    parameter DEPTH = 64,
    parameter ADDR_WIDTH = $clog2(DEPTH)
) (
    input                  clk,
    input                  enable,
    input                  write_enable,
    input [ADDR_WIDTH-1:0] address,
    input [     WIDTH-1:0] write_data,
    input [     WIDTH-1:0] read_data
);

  a_address_range :
  assert property (@(posedge clk) enable |-> (address < DEPTH))
  else $error("tf_ram_1rw address %0d past depth %0d", address, DEPTH);

endmodule

bind tf_ram_1rw tf_ram_1rw_chk #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_tf_ram_1rw_chk (
    .clk         (clk),
    .enable      (enable),
    .write_enable(write_enable),
    .address     (address),
    .write_data  (write_data),
    .read_data   (read_data)
);
