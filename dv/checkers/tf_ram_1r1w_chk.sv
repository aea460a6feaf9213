// Access rules for tf_ram_1r1w
module tf_ram_1r1w_chk #(
    parameter WIDTH = 8,
    parameter DEPTH = 64,
    parameter ADDR_WIDTH = $clog2(DEPTH)
) (
    input                  clk,
    input                  rst_n,
    input                  write_enable,
    input [ADDR_WIDTH-1:0] write_address,
    input [     WIDTH-1:0] write_data,
    input                  read_enable,
    input [ADDR_WIDTH-1:0] read_address,
    input [     WIDTH-1:0] read_data
);

  // Registers start random, and a reset that is low from time zero takes
  // effect only at the first edge, so checks start after that edge.
  bit reset_applied = 1'b0;
  always @(posedge clk) if (!rst_n) reset_applied <= 1'b1;

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_applied)
      !rst_n |-> !(read_enable || write_enable))
  else $error("tf_ram_1r1w enabled in reset");

  // The RAM gives X for this case, and the macro build gives whatever the
  // macro does, so a caller must never depend on it.
  a_no_same_address :
  assert property (@(posedge clk) disable iff (!reset_applied) (read_enable && write_enable) |-> (read_address != write_address))
  else $error("tf_ram_1r1w read and write of address %0d in one cycle", read_address);

  a_write_address_range :
  assert property (@(posedge clk) disable iff (!reset_applied) write_enable |-> (write_address < DEPTH))
  else $error("tf_ram_1r1w write address %0d past depth %0d", write_address, DEPTH);

  a_read_address_range :
  assert property (@(posedge clk) disable iff (!reset_applied) read_enable |-> (read_address < DEPTH))
  else $error("tf_ram_1r1w read address %0d past depth %0d", read_address, DEPTH);

endmodule

bind tf_ram_1r1w tf_ram_1r1w_chk #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_tf_ram_1r1w_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .write_enable (write_enable),
    .write_address(write_address),
    .write_data   (write_data),
    .read_enable  (read_enable),
    .read_address (read_address),
    .read_data    (read_data)
);
