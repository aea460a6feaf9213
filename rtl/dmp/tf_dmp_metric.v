// Level metrics of one dimension, five stages from the input register. The
// product t = (s * r) >> 8 is split over two stages, then the odd multiples
// of t and s are formed by shifts and adds and combined into the metric of
// every level of the 1024-QAM grid. Each metric is then taken relative to
// the metric of the level nearest to r, which is the largest, and clamped to
// 512 below it, so the max* trees run on 10-bit leaves with the same result.
module tf_dmp_metric (
    input              clk,
    input              enable,
    input      [ 15:0] sample_s0,
    input      [ 15:0] scale_s0,
    input      [  2:0] modulation_s0,
    input      [  2:0] modulation_s4,
    output reg [319:0] leaf_s5
);

  `include "tf_defs.vh"

  localparam SCALE_WIDTH = 16;
  localparam PART_WIDTH = 24;
  localparam T_WIDTH = 24;
  localparam LEVEL_WIDTH = 5;
  localparam LEVELS = 32;
  localparam HALF_LEVELS = 16;
  localparam A_WIDTH = 29;
  localparam B_WIDTH = 26;
  localparam X_WIDTH = 31;
  localparam METRIC_WIDTH = X_WIDTH - TF_FRAC_BITS;
  localparam DIFF_WIDTH = METRIC_WIDTH + 1;
  localparam LEAF_WIDTH = 10;
  localparam [LEAF_WIDTH-1:0] LEAF_FLOOR = {1'b1, {(LEAF_WIDTH - 1) {1'b0}}};

  // odd multiple (2c + 1) t
  function [A_WIDTH-1:0] times_odd;
    input [T_WIDTH-1:0] value;
    input [LEVEL_WIDTH-1:0] factor;
    reg [A_WIDTH-1:0] extended;
    integer bit_index;
    begin
      extended  = {{(A_WIDTH - T_WIDTH) {value[T_WIDTH-1]}}, value};
      times_odd = {A_WIDTH{1'b0}};
      for (bit_index = 0; bit_index < LEVEL_WIDTH; bit_index = bit_index + 1) begin
        if (factor[bit_index]) begin
          times_odd = times_odd + (extended << bit_index);
        end
      end
    end
  endfunction

  // odd square (2c + 1)^2 s
  function [B_WIDTH-1:0] times_square;
    input [SCALE_WIDTH-1:0] value;
    input [2*LEVEL_WIDTH-1:0] factor;
    reg [B_WIDTH-1:0] extended;
    integer bit_index;
    begin
      extended = {{(B_WIDTH - SCALE_WIDTH) {1'b0}}, value};
      times_square = {B_WIDTH{1'b0}};
      for (bit_index = 0; bit_index < 2 * LEVEL_WIDTH; bit_index = bit_index + 1) begin
        if (factor[bit_index]) begin
          times_square = times_square + (extended << bit_index);
        end
      end
    end
  endfunction

  // Stage 1, partial products and nearest level
  // t drops the low byte of the unsigned partial product
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PART_WIDTH-1:0] product_low_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [PART_WIDTH-1:0] product_high_s1;
  reg [SCALE_WIDTH-1:0] scale_s1;
  reg [LEVEL_WIDTH-1:0] level_s1;

  // a 16 x 8 bit product fits in 24 bits, so the sign bit of the 17 x 8 bit one repeats
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PART_WIDTH:0] product_high_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [6:0] sample_coarse;
  wire signed [7:0] nearest_unclamped;
  wire [LEVEL_WIDTH-1:0] half_count;
  wire [LEVEL_WIDTH-1:0] level_low;
  wire [LEVEL_WIDTH-1:0] level_high;
  reg [LEVEL_WIDTH-1:0] nearest;

  assign product_high_full = $signed({1'b0, scale_s0}) * $signed(sample_s0[15:8]);

  // The level nearest to r on the 32-level grid is (r >> 9) + 16, kept
  // inside the levels of the modulation.
  assign sample_coarse = sample_s0[15:9];
  assign nearest_unclamped = {sample_coarse[6], sample_coarse} + 8'sd16;
  assign half_count = 5'd1 << modulation_s0;
  assign level_low = 5'd16 - half_count;
  assign level_high = 5'd15 + half_count;

  always @(*) begin
    if (nearest_unclamped < $signed({3'b000, level_low})) begin
      nearest = level_low;
    end else if (nearest_unclamped > $signed({3'b000, level_high})) begin
      nearest = level_high;
    end else begin
      nearest = nearest_unclamped[LEVEL_WIDTH-1:0];
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      product_low_s1  <= scale_s0 * sample_s0[7:0];
      product_high_s1 <= product_high_full[PART_WIDTH-1:0];
      scale_s1        <= scale_s0;
      level_s1        <= nearest;
    end
  end

  // Stage 2, t
  reg [T_WIDTH-1:0] t_s2;
  reg [SCALE_WIDTH-1:0] scale_s2;
  reg [LEVEL_WIDTH-1:0] level_s2;

  always @(posedge clk) begin
    if (enable) begin
      t_s2     <= product_high_s1 + {8'd0, product_low_s1[PART_WIDTH-1:8]};
      scale_s2 <= scale_s1;
      level_s2 <= level_s1;
    end
  end

  // Stage 3, odd multiples
  reg [A_WIDTH*HALF_LEVELS-1:0] t_multiple_s3;
  reg [B_WIDTH*HALF_LEVELS-1:0] s_multiple_s3;
  reg [LEVEL_WIDTH-1:0] level_s3;

  genvar c;
  generate
    for (c = 0; c < HALF_LEVELS; c = c + 1) begin : g_multiple
      localparam [LEVEL_WIDTH-1:0] ODD = 2 * c + 1;
      localparam [2*LEVEL_WIDTH-1:0] ODD_SQUARE = (2 * c + 1) * (2 * c + 1);
      wire [A_WIDTH-1:0] t_multiple = times_odd(t_s2, ODD);
      wire [B_WIDTH-1:0] s_multiple = times_square(scale_s2, ODD_SQUARE);

      always @(posedge clk) begin
        if (enable) begin
          t_multiple_s3[A_WIDTH*c+:A_WIDTH] <= t_multiple;
          s_multiple_s3[B_WIDTH*c+:B_WIDTH] <= s_multiple;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (enable) begin
      level_s3 <= level_s2;
    end
  end

  // Stage 4, metrics 2 a t - a^2 s with a = 2 j - 31
  reg [METRIC_WIDTH*LEVELS-1:0] metric_s4;
  reg [METRIC_WIDTH-1:0] nearest_metric_s4;

  wire [3:0] nearest_index;
  wire [A_WIDTH-1:0] nearest_t_multiple;
  wire [B_WIDTH-1:0] nearest_s_multiple;
  wire [X_WIDTH-1:0] nearest_twice_t;
  wire [X_WIDTH-1:0] nearest_s_term;
  // metrics drop the four bits below the point
  /* verilator lint_off UNUSEDSIGNAL */
  wire [X_WIDTH-1:0] nearest_x;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar j;
  generate
    for (j = 0; j < LEVELS; j = j + 1) begin : g_metric
      localparam INDEX = (j < HALF_LEVELS) ? HALF_LEVELS - 1 - j : j - HALF_LEVELS;
      wire [A_WIDTH-1:0] t_multiple = t_multiple_s3[A_WIDTH*INDEX+:A_WIDTH];
      wire [X_WIDTH-1:0] twice_t = {t_multiple[A_WIDTH-1], t_multiple, 1'b0};
      wire [X_WIDTH-1:0] s_term = {
        {(X_WIDTH - B_WIDTH) {1'b0}}, s_multiple_s3[B_WIDTH*INDEX+:B_WIDTH]
      };
      /* verilator lint_off UNUSEDSIGNAL */
      wire [X_WIDTH-1:0] level_x;
      /* verilator lint_on UNUSEDSIGNAL */

      if (j < HALF_LEVELS) begin : g_negative
        assign level_x = {X_WIDTH{1'b0}} - twice_t - s_term;
      end else begin : g_positive
        assign level_x = twice_t - s_term;
      end

      always @(posedge clk) begin
        if (enable) begin
          metric_s4[METRIC_WIDTH*j+:METRIC_WIDTH] <= level_x[X_WIDTH-1:TF_FRAC_BITS];
        end
      end
    end
  endgenerate

  // Nearest level metric
  assign nearest_index = level_s3[4] ? level_s3[3:0] : ~level_s3[3:0];
  assign nearest_t_multiple = t_multiple_s3[A_WIDTH*nearest_index+:A_WIDTH];
  assign nearest_s_multiple = s_multiple_s3[B_WIDTH*nearest_index+:B_WIDTH];
  assign nearest_twice_t = {nearest_t_multiple[A_WIDTH-1], nearest_t_multiple, 1'b0};
  assign nearest_s_term = {{(X_WIDTH - B_WIDTH) {1'b0}}, nearest_s_multiple};
  assign nearest_x = level_s3[4] ? nearest_twice_t - nearest_s_term :
      {X_WIDTH{1'b0}} - nearest_twice_t - nearest_s_term;

  always @(posedge clk) begin
    if (enable) begin
      nearest_metric_s4 <= nearest_x[X_WIDTH-1:TF_FRAC_BITS];
    end
  end

  // Stage 5, relative clamped metrics
  wire [LEAF_WIDTH*LEVELS-1:0] relative;
  wire [LEVEL_WIDTH:0] level_count = 6'd2 << modulation_s4;

  generate
    for (j = 0; j < LEVELS; j = j + 1) begin : g_relative
      wire [METRIC_WIDTH-1:0] level_metric = metric_s4[METRIC_WIDTH*j+:METRIC_WIDTH];
      wire [DIFF_WIDTH-1:0] difference =
          {level_metric[METRIC_WIDTH-1], level_metric} -
          {nearest_metric_s4[METRIC_WIDTH-1], nearest_metric_s4};

      // Levels of the modulation are never above the reference, so only
      // the lower side is clamped.
      wire too_low = difference[DIFF_WIDTH-1] & ~(&difference[DIFF_WIDTH-2:LEAF_WIDTH-1]);

      assign relative[LEAF_WIDTH*j+:LEAF_WIDTH] = too_low ? LEAF_FLOOR : difference[LEAF_WIDTH-1:0];
    end

    for (j = 0; j < LEVELS; j = j + 1) begin : g_leaf
      reg [LEAF_WIDTH-1:0] leaf;

      always @(*) begin
        leaf = LEAF_FLOOR;
        if (j < level_count) begin
          case (modulation_s4)
            3'd0: leaf = relative[LEAF_WIDTH*((j+15)%LEVELS)+:LEAF_WIDTH];
            3'd1: leaf = relative[LEAF_WIDTH*((j+14)%LEVELS)+:LEAF_WIDTH];
            3'd2: leaf = relative[LEAF_WIDTH*((j+12)%LEVELS)+:LEAF_WIDTH];
            3'd3: leaf = relative[LEAF_WIDTH*((j+8)%LEVELS)+:LEAF_WIDTH];
            default: leaf = relative[LEAF_WIDTH*j+:LEAF_WIDTH];
          endcase
        end
      end

      always @(posedge clk) begin
        if (enable) begin
          leaf_s5[LEAF_WIDTH*j+:LEAF_WIDTH] <= leaf;
        end
      end
    end
  endgenerate

endmodule
