// Simulation models of the ASAP7 register-file macros, for the gate-level check
`timescale 1ns / 1ps

// Two-port array with a registered read port. The contents start at X and
// nothing is initialized. A cycle without a read, a read of the word being
// written and any unknown enable or address give X read data, so the netlist
// cannot come to rely on a value the macro does not hold.
module tf_gate_regfile #(
    parameter WIDTH = 64,
    parameter DEPTH = 64,
    parameter ADDR_WIDTH = 6
) (
    input                       wclk,
    input                       wen_in,
    input      [ADDR_WIDTH-1:0] waddr_in,
    input      [     WIDTH-1:0] wdata_in,
    input      [     WIDTH-1:0] wmask_in,
    input                       rclk,
    input                       ren_in,
    input      [ADDR_WIDTH-1:0] raddr_in,
    output reg [     WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] word[0:DEPTH-1];
  integer index;

  // write port
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      word[waddr_in] <= (wdata_in & wmask_in) | (word[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (index = 0; index < DEPTH; index = index + 1) begin
        word[index] <= {WIDTH{1'bx}};
      end
    end
  end

  // read port
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx && !(wen_in !== 1'b0 && waddr_in === raddr_in)) begin
      rdata_out <= word[raddr_in];
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule

module fakeregfile_32x46 (
    input         wclk,
    input         wen_in,
    input  [ 4:0] waddr_in,
    input  [45:0] wdata_in,
    input  [45:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 4:0] raddr_in,
    output [45:0] rdata_out
);

  tf_gate_regfile #(
      .WIDTH(46),
      .DEPTH(32),
      .ADDR_WIDTH(5)
  ) u_array (
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in),
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_64x64 (
    input         wclk,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out
);

  tf_gate_regfile #(
      .WIDTH(64),
      .DEPTH(64),
      .ADDR_WIDTH(6)
  ) u_array (
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in),
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_128x64 (
    input         wclk,
    input         wen_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 6:0] raddr_in,
    output [63:0] rdata_out
);

  tf_gate_regfile #(
      .WIDTH(64),
      .DEPTH(128),
      .ADDR_WIDTH(7)
  ) u_array (
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in),
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out)
  );

endmodule
