// Access rules for tf_ram_1rw
module tf_ram_1rw_chk #(
    parameter WIDTH = 8,
    parameter DEPTH = 64,
    parameter ADDR_WIDTH = $clog2(DEPTH)
) (
    input                  clk,
    input                  rst_n,
    input                  enable,
    input                  write_enable,
    input [ADDR_WIDTH-1:0] address,
    input [     WIDTH-1:0] write_data,
    input [     WIDTH-1:0] read_data
);

  // Registers start random, and a reset that is low from time zero takes
  // effect only at the first edge, so checks start after that edge.
  bit reset_applied = 1'b0;
  always @(posedge clk) if (!rst_n) reset_applied <= 1'b1;

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_applied) !rst_n |-> !enable)
  else $error("tf_ram_1rw enabled in reset");

  a_address_range :
  assert property (@(posedge clk) disable iff (!reset_applied) enable |-> (address < DEPTH))
  else $error("tf_ram_1rw address %0d past depth %0d", address, DEPTH);

endmodule

bind tf_ram_1rw tf_ram_1rw_chk #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_tf_ram_1rw_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .enable      (enable),
    .write_enable(write_enable),
    .address     (address),
    .write_data  (write_data),
    .read_data   (read_data)
);
