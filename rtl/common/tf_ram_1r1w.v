// RAM with one read port and one write port
module tf_ram_1r1w #(
    parameter WIDTH = 8,
    parameter DEPTH = 64,
    parameter ADDR_WIDTH = $clog2(DEPTH),
    // read only in the macro build
    /* verilator lint_off UNUSEDPARAM */
    parameter FORCE_MACRO = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input                   clk,
    // The array has no reset. rst_n is read only by the bound checker,
    // which requires every enable to stay low while it is asserted.
    /* verilator lint_off UNUSEDSIGNAL */
    input                   rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input                   write_enable,
    input  [ADDR_WIDTH-1:0] write_address,
    input  [     WIDTH-1:0] write_data,
    input                   read_enable,
    input  [ADDR_WIDTH-1:0] read_address,
    // valid the cycle after a read, held until the next
    output [     WIDTH-1:0] read_data
);

  // Arrays above 4,096 bits go onto ASAP7 register-file macros in the macro
  // build, and smaller ones stay as flops unless FORCE_MACRO is set.
`ifdef TF_ASAP7_MACROS
  localparam USE_MACRO = FORCE_MACRO || (WIDTH * DEPTH > 4096);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
      tf_ram_macro_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_macro (
          .clk(clk),
          .write_enable(write_enable),
          .write_address(write_address),
          .write_data(write_data),
          .read_enable(read_enable),
          .read_address(read_address),
          .read_data(read_data)
      );
    end else begin : g_flop
      reg [WIDTH-1:0] ram_word  [0:DEPTH-1];
      reg [WIDTH-1:0] read_word;

      always @(posedge clk) begin
        if (write_enable) begin
          ram_word[write_address] <= write_data;
        end
      end

      // We return X for a read of the address written in the same cycle, so
      // callers cannot come to rely on either order.
      always @(posedge clk) begin
        if (read_enable) begin
          if (write_enable && write_address == read_address) begin
            read_word <= {WIDTH{1'bx}};
          end else begin
            read_word <= ram_word[read_address];
          end
        end
      end

      assign read_data = read_word;
    end
  endgenerate

endmodule
