// Max* of two values with the selected correction term
module tf_maxstar #(
    parameter WIDTH = 13,
    // Wrapped operands and result. Without it, WIDTH must be wide enough that
    // the corrected sum cannot overflow.
    parameter MODULO = 0,
    // register between compare and correction add
    parameter REGISTERED = 0
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // only the registered build uses the clock
    input              clk,
    input              enable,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [      1:0] correction,
    input  [WIDTH-1:0] a,
    input  [WIDTH-1:0] b,
    output [WIDTH-1:0] result
);

  `include "tf_defs.vh"
  `include "tf_correction.vh"

  localparam DIFF_WIDTH = MODULO ? WIDTH : WIDTH + 1;
  localparam CLIP_WIDTH = 6;
  localparam [CLIP_WIDTH-1:0] CLIP_MAX = {CLIP_WIDTH{1'b1}};

  // larger operand and distance
  wire [DIFF_WIDTH-1:0] diff_ab;
  wire [DIFF_WIDTH-1:0] diff_ba;
  wire a_larger;
  wire [DIFF_WIDTH-1:0] magnitude;
  wire magnitude_large;
  wire [WIDTH-1:0] larger;
  wire [CLIP_WIDTH-1:0] distance;

  // compare and select
  generate
    if (MODULO) begin : g_modulo
      assign diff_ab = a - b;
      assign diff_ba = b - a;
    end else begin : g_signed
      // one bit wider, no wrap
      assign diff_ab = {a[WIDTH-1], a} - {b[WIDTH-1], b};
      assign diff_ba = {b[WIDTH-1], b} - {a[WIDTH-1], a};
    end
  endgenerate

  assign a_larger = ~diff_ab[DIFF_WIDTH-1];
  assign larger = a_larger ? a : b;
  assign magnitude = a_larger ? diff_ab : diff_ba;

  // We clip the magnitude to six bits because no distance from 58 up gets a
  // correction. The most negative wrapped difference has no positive
  // magnitude, but its top bit is set, so it clips as well.
  assign magnitude_large = |magnitude[DIFF_WIDTH-1:CLIP_WIDTH];
  assign distance = magnitude_large ? CLIP_MAX : magnitude[CLIP_WIDTH-1:0];

  // optional register between the halves
  wire [WIDTH-1:0] larger_held;
  wire [CLIP_WIDTH-1:0] distance_held;

  generate
    if (REGISTERED) begin : g_registered
      reg [WIDTH-1:0] larger_s1;
      reg [CLIP_WIDTH-1:0] distance_s1;

      always @(posedge clk) begin
        if (enable) begin
          larger_s1   <= larger;
          distance_s1 <= distance;
        end
      end

      assign larger_held   = larger_s1;
      assign distance_held = distance_s1;
    end else begin : g_direct
      assign larger_held   = larger;
      assign distance_held = distance;
    end
  endgenerate

  // correction
  wire [3:0] offset = correction_offset(correction, distance_held);

  assign result = larger_held + {{(WIDTH - 4) {1'b0}}, offset};

endmodule
