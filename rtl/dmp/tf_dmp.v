// Soft demapper for four symbols a cycle. Each of the eight dimensions (I and
// Q of every symbol) has its own metric and tree pipeline, and the settings
// of every group travel beside its data, so groups of different jobs follow
// each other without a gap. The whole pipeline advances on one registered
// enable, and a skid register at the output takes the group that is still
// moving when the output stalls.
module tf_dmp (
    input              clk,
    input              rst_n,
    input              in_valid,
    output             in_ready,
    // bits 63:48 of every symbol are unused
    /* verilator lint_off UNUSEDSIGNAL */
    input      [255:0] in_symbols,
    /* verilator lint_on UNUSEDSIGNAL */
    input      [  2:0] in_count,
    input      [  2:0] in_modulation,
    input      [  1:0] in_correction,
    input              in_owner,
    input              in_last,
    output reg         out_valid,
    input              out_ready,
    output reg [319:0] out_llr,
    output reg [  5:0] out_count,
    output reg         out_owner,
    output reg         out_last
);

  `include "tf_defs.vh"

  localparam SYMBOLS = 4;
  localparam LANES = 2 * SYMBOLS;
  localparam SYMBOL_WIDTH = 64;
  localparam SAMPLE_WIDTH = 16;
  localparam SCALE_LSB = 32;
  localparam BITS_MAX = 5;
  localparam MODULATION_MAX = 3'd4;
  localparam LEAF_BUS_WIDTH = 320;
  localparam NODE_WIDTH = 11;
  localparam SIDE_BUS_WIDTH = 2 * NODE_WIDTH * BITS_MAX;
  localparam LANE_LLR_WIDTH = TF_LLR_WIDTH * BITS_MAX;
  localparam OUT_BYTES = 40;
  localparam COUNT_WIDTH = 6;
  localparam [NODE_WIDTH:0] LLR_LIMIT = TF_LLR_MAX;

  // Settings word: last, owner, count, correction, modulation
  localparam SETTING_WIDTH = 10;
  localparam STAGES = 10;
  localparam LAST_BIT = 9;
  localparam OWNER_BIT = 8;
  localparam COUNT_LSB = 5;
  localparam CORRECTION_LSB = 3;

  // Pipeline enable
  reg  skid_full;
  wire enable = ~skid_full;

  assign in_ready = enable;

  // Input register and settings pipeline
  reg [STAGES-1:0] stage_valid;
  reg [SETTING_WIDTH-1:0] stage_setting[0:STAGES-1];
  reg [SAMPLE_WIDTH*LANES-1:0] sample_s0;
  reg [SAMPLE_WIDTH*SYMBOLS-1:0] scale_s0;

  wire [2:0] in_modulation_clamped = (in_modulation > MODULATION_MAX) ? MODULATION_MAX : in_modulation;
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= {STAGES{1'b0}};
    end else if (enable) begin
      stage_valid <= {stage_valid[STAGES-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      stage_setting[0] <= {in_last, in_owner, in_count, in_correction, in_modulation_clamped};
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        stage_setting[stage] <= stage_setting[stage-1];
      end
    end
  end

  genvar n;
  generate
    for (n = 0; n < SYMBOLS; n = n + 1) begin : g_symbol
      always @(posedge clk) begin
        if (enable) begin
          sample_s0[SAMPLE_WIDTH*(2*n)+:SAMPLE_WIDTH] <= in_symbols[SYMBOL_WIDTH*n+:SAMPLE_WIDTH];
          sample_s0[SAMPLE_WIDTH*(2*n+1)+:SAMPLE_WIDTH] <=
              in_symbols[SYMBOL_WIDTH*n+SAMPLE_WIDTH+:SAMPLE_WIDTH];
          scale_s0[SAMPLE_WIDTH*n+:SAMPLE_WIDTH] <= in_symbols[SYMBOL_WIDTH*n+SCALE_LSB+:SAMPLE_WIDTH];
        end
      end
    end
  endgenerate

  wire [2:0] modulation_s0 = stage_setting[0][2:0];
  wire [2:0] modulation_s4 = stage_setting[4][2:0];
  wire [1:0] correction_s5 = stage_setting[5][CORRECTION_LSB+:TF_CORR_WIDTH];
  wire [1:0] correction_s6 = stage_setting[6][CORRECTION_LSB+:TF_CORR_WIDTH];
  wire [1:0] correction_s7 = stage_setting[7][CORRECTION_LSB+:TF_CORR_WIDTH];
  wire [1:0] correction_s8 = stage_setting[8][CORRECTION_LSB+:TF_CORR_WIDTH];
  wire [2:0] modulation_s9 = stage_setting[9][2:0];
  wire [2:0] count_s9 = stage_setting[9][COUNT_LSB+:3];
  wire owner_s9 = stage_setting[9][OWNER_BIT];
  wire last_s9 = stage_setting[9][LAST_BIT];
  wire valid_s9 = stage_valid[STAGES-1];

  // Dimension pipelines, label bit i at [8 i]
  wire [LANE_LLR_WIDTH*LANES-1:0] lane_llr;

  generate
    for (n = 0; n < LANES; n = n + 1) begin : g_lane
      wire [LEAF_BUS_WIDTH-1:0] leaf_s5;
      wire [SIDE_BUS_WIDTH-1:0] side_s9;

      tf_dmp_metric u_metric (
          .clk          (clk),
          .enable       (enable),
          .sample_s0    (sample_s0[SAMPLE_WIDTH*n+:SAMPLE_WIDTH]),
          .scale_s0     (scale_s0[SAMPLE_WIDTH*(n/2)+:SAMPLE_WIDTH]),
          .modulation_s0(modulation_s0),
          .modulation_s4(modulation_s4),
          .leaf_s5      (leaf_s5)
      );

      tf_dmp_tree u_tree (
          .clk          (clk),
          .enable       (enable),
          .correction_s5(correction_s5),
          .correction_s6(correction_s6),
          .correction_s7(correction_s7),
          .correction_s8(correction_s8),
          .leaf_s5      (leaf_s5),
          .side_s9      (side_s9)
      );

      genvar i;
      for (i = 0; i < BITS_MAX; i = i + 1) begin : g_bit
        wire [NODE_WIDTH-1:0] side_zero = side_s9[2*NODE_WIDTH*i+:NODE_WIDTH];
        wire [NODE_WIDTH-1:0] side_one = side_s9[2*NODE_WIDTH*i+NODE_WIDTH+:NODE_WIDTH];
        wire [NODE_WIDTH:0] difference = {side_zero[NODE_WIDTH-1], side_zero} -
            {side_one[NODE_WIDTH-1], side_one};
        wire above = $signed(difference) > $signed(LLR_LIMIT);
        wire below = $signed(difference) < -$signed(LLR_LIMIT);
        wire [TF_LLR_WIDTH-1:0] saturated = above ? TF_LLR_MAX[TF_LLR_WIDTH-1:0] :
            below ? -TF_LLR_MAX[TF_LLR_WIDTH-1:0] : difference[TF_LLR_WIDTH-1:0];

        assign lane_llr[LANE_LLR_WIDTH*n+TF_LLR_WIDTH*i+:TF_LLR_WIDTH] = saturated;
      end
    end
  endgenerate

  // Output bytes, I bits then Q bits of each symbol, highest label bit first
  reg [COUNT_WIDTH-1:0] llr_count;
  wire [OUT_BYTES*TF_LLR_WIDTH-1:0] packed_llr;

  always @(*) begin
    case (modulation_s9)
      3'd0: llr_count = {2'b00, count_s9, 1'b0};
      3'd1: llr_count = {1'b0, count_s9, 2'b00};
      3'd2: llr_count = {1'b0, count_s9, 2'b00} + {2'b00, count_s9, 1'b0};
      3'd3: llr_count = {count_s9, 3'b000};
      default: llr_count = {count_s9, 3'b000} + {2'b00, count_s9, 1'b0};
    endcase
  end

  genvar m;
  genvar code;
  generate
    for (m = 0; m < OUT_BYTES; m = m + 1) begin : g_byte
      wire [TF_LLR_WIDTH*BITS_MAX-1:0] candidate;
      reg [TF_LLR_WIDTH-1:0] llr_byte;

      for (code = 0; code < BITS_MAX; code = code + 1) begin : g_modulation
        localparam BITS = code + 1;
        localparam INSIDE = m < 8 * BITS;
        localparam WITHIN = m % (2 * BITS);
        localparam LANE = INSIDE ? 2 * (m / (2 * BITS)) + (WITHIN >= BITS ? 1 : 0) : 0;
        localparam LABEL_BIT = (WITHIN < BITS) ? BITS - 1 - WITHIN : 2 * BITS - 1 - WITHIN;

        assign candidate[TF_LLR_WIDTH*code+:TF_LLR_WIDTH] = INSIDE ?
            lane_llr[LANE_LLR_WIDTH*LANE+TF_LLR_WIDTH*LABEL_BIT+:TF_LLR_WIDTH] : {TF_LLR_WIDTH{1'b0}};
      end

      always @(*) begin
        if (m >= llr_count) begin
          llr_byte = {TF_LLR_WIDTH{1'b0}};
        end else begin
          case (modulation_s9)
            3'd0: llr_byte = candidate[TF_LLR_WIDTH*0+:TF_LLR_WIDTH];
            3'd1: llr_byte = candidate[TF_LLR_WIDTH*1+:TF_LLR_WIDTH];
            3'd2: llr_byte = candidate[TF_LLR_WIDTH*2+:TF_LLR_WIDTH];
            3'd3: llr_byte = candidate[TF_LLR_WIDTH*3+:TF_LLR_WIDTH];
            default: llr_byte = candidate[TF_LLR_WIDTH*4+:TF_LLR_WIDTH];
          endcase
        end
      end

      assign packed_llr[TF_LLR_WIDTH*m+:TF_LLR_WIDTH] = llr_byte;
    end
  endgenerate

  // Output and skid registers
  reg [OUT_BYTES*TF_LLR_WIDTH-1:0] skid_llr;
  reg [COUNT_WIDTH-1:0] skid_count;
  reg skid_owner;
  reg skid_last;

  wire out_free = ~out_valid | out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      skid_full <= 1'b0;
    end else if (enable) begin
      if (out_free) begin
        out_valid <= valid_s9;
      end else if (valid_s9) begin
        skid_full <= 1'b1;
      end
    end else if (out_ready) begin
      skid_full <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (enable && valid_s9) begin
      if (out_free) begin
        out_llr   <= packed_llr;
        out_count <= llr_count;
        out_owner <= owner_s9;
        out_last  <= last_s9;
      end else begin
        skid_llr   <= packed_llr;
        skid_count <= llr_count;
        skid_owner <= owner_s9;
        skid_last  <= last_s9;
      end
    end else if (!enable && out_ready) begin
      out_llr   <= skid_llr;
      out_count <= skid_count;
      out_owner <= skid_owner;
      out_last  <= skid_last;
    end
  end

endmodule
