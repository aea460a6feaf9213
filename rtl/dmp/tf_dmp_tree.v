// Max* trees of one dimension, one max* level per stage over the 32-level
// grid. The segment tree folds adjacent level pairs. The two side trees of
// label bit i start from the segment nodes of level i, over which the Gray
// label bit runs 0, 1, 1, 0, and then fold adjacent pairs. Every bit ends
// after four levels with its side 0 and side 1 values.
module tf_dmp_tree (
    input              clk,
    input              enable,
    input      [  1:0] correction_s5,
    input      [  1:0] correction_s6,
    input      [  1:0] correction_s7,
    input      [  1:0] correction_s8,
    input      [319:0] leaf_s5,
    output reg [109:0] side_s9
);

  localparam LEAF_WIDTH = 10;
  localparam WIDTH = 11;
  localparam LEVELS = 32;

  genvar n;

  // leaves, one bit wider
  wire [WIDTH*LEVELS-1:0] leaf;

  generate
    for (n = 0; n < LEVELS; n = n + 1) begin : g_leaf
      assign leaf[WIDTH*n+:WIDTH] = {
        leaf_s5[LEAF_WIDTH*n+LEAF_WIDTH-1], leaf_s5[LEAF_WIDTH*n+:LEAF_WIDTH]
      };
    end
  endgenerate

  // Depth 1
  wire [WIDTH*16-1:0] segment1;
  wire [WIDTH*16-1:0] bit0_1;
  reg  [WIDTH*16-1:0] segment1_s6;
  reg  [WIDTH*16-1:0] bit0_s6;

  tf_dmp_fold #(
      .COUNT(32),
      .GRAY (0),
      .WIDTH(WIDTH)
  ) u_segment1 (
      .correction(correction_s5),
      .values    (leaf),
      .result    (segment1)
  );

  tf_dmp_fold #(
      .COUNT(32),
      .GRAY (1),
      .WIDTH(WIDTH)
  ) u_bit0_1 (
      .correction(correction_s5),
      .values    (leaf),
      .result    (bit0_1)
  );

  always @(posedge clk) begin
    if (enable) begin
      segment1_s6 <= segment1;
      bit0_s6     <= bit0_1;
    end
  end

  // Depth 2
  wire [WIDTH*8-1:0] segment2;
  wire [WIDTH*8-1:0] bit1_2;
  wire [WIDTH*8-1:0] bit0_2;
  reg  [WIDTH*8-1:0] segment2_s7;
  reg  [WIDTH*8-1:0] bit1_s7;
  reg  [WIDTH*8-1:0] bit0_s7;

  tf_dmp_fold #(
      .COUNT(16),
      .GRAY (0),
      .WIDTH(WIDTH)
  ) u_segment2 (
      .correction(correction_s6),
      .values    (segment1_s6),
      .result    (segment2)
  );

  tf_dmp_fold #(
      .COUNT(16),
      .GRAY (1),
      .WIDTH(WIDTH)
  ) u_bit1_2 (
      .correction(correction_s6),
      .values    (segment1_s6),
      .result    (bit1_2)
  );

  tf_dmp_fold #(
      .COUNT(16),
      .GRAY (0),
      .WIDTH(WIDTH)
  ) u_bit0_2 (
      .correction(correction_s6),
      .values    (bit0_s6),
      .result    (bit0_2)
  );

  always @(posedge clk) begin
    if (enable) begin
      segment2_s7 <= segment2;
      bit1_s7     <= bit1_2;
      bit0_s7     <= bit0_2;
    end
  end

  // Depth 3
  wire [WIDTH*4-1:0] segment3;
  wire [WIDTH*4-1:0] bit2_3;
  wire [WIDTH*4-1:0] bit1_3;
  wire [WIDTH*4-1:0] bit0_3;
  reg  [WIDTH*4-1:0] segment3_s8;
  reg  [WIDTH*4-1:0] bit2_s8;
  reg  [WIDTH*4-1:0] bit1_s8;
  reg  [WIDTH*4-1:0] bit0_s8;

  tf_dmp_fold #(
      .COUNT(8),
      .GRAY (0),
      .WIDTH(WIDTH)
  ) u_segment3 (
      .correction(correction_s7),
      .values    (segment2_s7),
      .result    (segment3)
  );

  tf_dmp_fold #(
      .COUNT(8),
      .GRAY (1),
      .WIDTH(WIDTH)
  ) u_bit2_3 (
      .correction(correction_s7),
      .values    (segment2_s7),
      .result    (bit2_3)
  );

  tf_dmp_fold #(
      .COUNT(8),
      .GRAY (0),
      .WIDTH(WIDTH)
  ) u_bit1_3 (
      .correction(correction_s7),
      .values    (bit1_s7),
      .result    (bit1_3)
  );

  tf_dmp_fold #(
      .COUNT(8),
      .GRAY (0),
      .WIDTH(WIDTH)
  ) u_bit0_3 (
      .correction(correction_s7),
      .values    (bit0_s7),
      .result    (bit0_3)
  );

  always @(posedge clk) begin
    if (enable) begin
      segment3_s8 <= segment3;
      bit2_s8     <= bit2_3;
      bit1_s8     <= bit1_3;
      bit0_s8     <= bit0_3;
    end
  end

  // Depth 4, bit i at [2 WIDTH i], side 0 first
  wire [WIDTH*2-1:0] bit4_4;
  wire [WIDTH*2-1:0] bit3_4;
  wire [WIDTH*2-1:0] bit2_4;
  wire [WIDTH*2-1:0] bit1_4;
  wire [WIDTH*2-1:0] bit0_4;

  tf_dmp_fold #(
      .COUNT(4),
      .GRAY (0),
      .WIDTH(WIDTH)
  ) u_segment4 (
      .correction(correction_s8),
      .values    (segment3_s8),
      .result    (bit4_4)
  );

  tf_dmp_fold #(
      .COUNT(4),
      .GRAY (1),
      .WIDTH(WIDTH)
  ) u_bit3_4 (
      .correction(correction_s8),
      .values    (segment3_s8),
      .result    (bit3_4)
  );

  tf_dmp_fold #(
      .COUNT(4),
      .GRAY (0),
      .WIDTH(WIDTH)
  ) u_bit2_4 (
      .correction(correction_s8),
      .values    (bit2_s8),
      .result    (bit2_4)
  );

  tf_dmp_fold #(
      .COUNT(4),
      .GRAY (0),
      .WIDTH(WIDTH)
  ) u_bit1_4 (
      .correction(correction_s8),
      .values    (bit1_s8),
      .result    (bit1_4)
  );

  tf_dmp_fold #(
      .COUNT(4),
      .GRAY (0),
      .WIDTH(WIDTH)
  ) u_bit0_4 (
      .correction(correction_s8),
      .values    (bit0_s8),
      .result    (bit0_4)
  );

  always @(posedge clk) begin
    if (enable) begin
      side_s9 <= {bit4_4, bit3_4, bit2_4, bit1_4, bit0_4};
    end
  end

endmodule
