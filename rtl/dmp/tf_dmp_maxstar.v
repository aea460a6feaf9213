// Max* of two demapper node values
module tf_dmp_maxstar #(
    parameter WIDTH = 11
) (
    input  [      1:0] correction,
    input  [WIDTH-1:0] a,
    input  [WIDTH-1:0] b,
    output [WIDTH-1:0] result
);

  `include "tf_defs.vh"
  `include "tf_correction.vh"

  localparam DIFF_WIDTH = WIDTH + 1;
  localparam CLIP_WIDTH = 6;
  localparam [CLIP_WIDTH-1:0] CLIP_MAX = {CLIP_WIDTH{1'b1}};

  wire [DIFF_WIDTH-1:0] diff_ab;
  wire [DIFF_WIDTH-1:0] diff_ba;
  wire a_larger;
  wire [WIDTH-1:0] larger;
  wire [DIFF_WIDTH-1:0] magnitude;
  wire [CLIP_WIDTH-1:0] distance;

  // Compare and select
  assign diff_ab = {a[WIDTH-1], a} - {b[WIDTH-1], b};
  assign diff_ba = {b[WIDTH-1], b} - {a[WIDTH-1], a};
  assign a_larger = ~diff_ab[DIFF_WIDTH-1];
  assign larger = a_larger ? a : b;
  assign magnitude = a_larger ? diff_ab : diff_ba;

  // Every correction mode gives 0 from a distance of 58 up, so six bits suffice
  assign distance = |magnitude[DIFF_WIDTH-1:CLIP_WIDTH] ? CLIP_MAX : magnitude[CLIP_WIDTH-1:0];

  // Correction
  wire [3:0] offset = correction_offset(correction, distance);

  assign result = larger + {{(WIDTH - 4) {1'b0}}, offset};

endmodule
