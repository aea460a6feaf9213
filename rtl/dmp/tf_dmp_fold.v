// One max* level of the demapper trees
module tf_dmp_fold #(
    parameter COUNT = 4,
    parameter GRAY  = 0,
    parameter WIDTH = 11
) (
    input  [              1:0] correction,
    input  [  WIDTH*COUNT-1:0] values,
    output [WIDTH*COUNT/2-1:0] result
);

  localparam HALF = COUNT / 2;
  localparam QUARTER = COUNT / 4;

  // Adjacent folding pairs 2n and 2n + 1. Gray folding pairs 4q with 4q + 3
  // into the first half (label bit 0) and 4q + 1 with 4q + 2 into the second
  // half (label bit 1).
  genvar n;
  generate
    for (n = 0; n < HALF; n = n + 1) begin : g_pair
      localparam FIRST = GRAY ? ((n < QUARTER) ? 4 * n : 4 * (n - QUARTER) + 1) : 2 * n;
      localparam SECOND = GRAY ? ((n < QUARTER) ? 4 * n + 3 : 4 * (n - QUARTER) + 2) : 2 * n + 1;

      tf_dmp_maxstar #(
          .WIDTH(WIDTH)
      ) u_maxstar (
          .correction(correction),
          .a         (values[WIDTH*FIRST+:WIDTH]),
          .b         (values[WIDTH*SECOND+:WIDTH]),
          .result    (result[WIDTH*n+:WIDTH])
      );
    end
  endgenerate

endmodule
