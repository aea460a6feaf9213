// Single-port RAM
module tf_ram_1rw #(
    parameter WIDTH = 8,
    parameter DEPTH = 64,
    parameter ADDR_WIDTH = $clog2(DEPTH)
) (
    input                   clk,
    // The array has no reset. rst_n is read only by the bound checker,
    // which requires every enable to stay low while it is asserted.
    /* verilator lint_off UNUSEDSIGNAL */
    input                   rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input                   enable,
    input                   write_enable,
    input  [ADDR_WIDTH-1:0] address,
    input  [     WIDTH-1:0] write_data,
    // valid the cycle after a read, held until the next
    output [     WIDTH-1:0] read_data
);

  // Arrays above 4,096 bits go onto ASAP7 macros in the macro build, and
  // smaller ones stay as flops.
`ifdef TF_ASAP7_MACROS
  localparam USE_MACRO = (WIDTH * DEPTH > 4096);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
      tf_ram_macro_1rw #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_macro (
          .clk(clk),
          .enable(enable),
          .write_enable(write_enable),
          .address(address),
          .write_data(write_data),
          .read_data(read_data)
      );
    end else begin : g_flop
      reg [WIDTH-1:0] ram_word  [0:DEPTH-1];
      reg [WIDTH-1:0] read_word;

      always @(posedge clk) begin
        if (enable) begin
          if (write_enable) begin
            ram_word[address] <= write_data;
          end else begin
            read_word <= ram_word[address];
          end
        end
      end

      assign read_data = read_word;
    end
  endgenerate

endmodule
