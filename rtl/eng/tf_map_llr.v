// A-posteriori LLR stage. Both metric vectors are first taken relative to
// state 0, then every state gives one candidate per input bit, and two max*
// trees in state order reduce the candidates to m0 and m1, one tree level
// every two cycles. The last stages form the extrinsic with its scale and
// saturation, the exported LLR and the hard decision.
module tf_map_llr (
    input          clk,
    input          rst_n,
    input          enable,
    input          code,
    input  [  1:0] correction,
    input  [  4:0] scale,
    input          in_valid,
    input  [207:0] alpha,
    input  [207:0] beta,
    input  [  9:0] gamma_a,
    input  [  7:0] gamma_b,
    input  [  7:0] in_ls,
    input  [ 27:0] in_tag,
    output         out_valid,
    output [ 27:0] out_tag,
    output [  8:0] out_extrinsic,
    output [  7:0] out_ls,
    output [  7:0] out_llr,
    output         out_hard
);

  `include "tf_defs.vh"
  `include "tf_trellis.vh"

  localparam MW = TF_METRIC_WIDTH;
  localparam LW = TF_LLR_STAGE_WIDTH;
  localparam TREE_NODES = 2 * TF_STATES - 1;
  localparam TW = TF_MAP_TAG_WIDTH;
  localparam SIDE_WIDTH = 1 + 10 + 8 + TW;
  localparam SIDE_STAGES = 12;

  // side band
  reg  [ SIDE_STAGES:1] llr_valid_side;
  reg  [SIDE_WIDTH-2:0] llr_side       [1:SIDE_STAGES];
  wire [SIDE_WIDTH-2:0] llr_side_in;
  wire [           9:0] llr_a_s11;

  assign llr_side_in = {gamma_a, in_ls, in_tag};
  assign llr_a_s11   = llr_side[11][SIDE_WIDTH-2-:10];

  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid_side <= {SIDE_STAGES{1'b0}};
    end else if (enable) begin
      llr_valid_side <= {llr_valid_side[SIDE_STAGES-1:1], in_valid};
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      llr_side[1] <= llr_side_in;
      for (stage = 2; stage <= SIDE_STAGES; stage = stage + 1) begin
        llr_side[stage] <= llr_side[stage-1];
      end
    end
  end

  // Metrics relative to state 0
  reg [MW*TF_STATES-1:0] llr_alpha_s1;
  reg [MW*TF_STATES-1:0] llr_beta_s1;
  reg [7:0] llr_b_s1;

  genvar state;
  generate
    for (state = 0; state < TF_STATES; state = state + 1) begin : g_relative
      always @(posedge clk) begin
        if (enable) begin
          llr_alpha_s1[MW*state+:MW] <= alpha[MW*state+:MW] - alpha[MW-1:0];
          llr_beta_s1[MW*state+:MW]  <= beta[MW*state+:MW] - beta[MW-1:0];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (enable) begin
      llr_b_s1 <= gamma_b;
    end
  end

  // Candidates, tree level 0
  reg [LW*TREE_NODES-1:0] llr_node_0;
  reg [LW*TREE_NODES-1:0] llr_node_1;
  wire [LW-1:0] llr_parity_gamma = {{(LW - 8) {llr_b_s1[7]}}, llr_b_s1};

  generate
    for (state = 0; state < TF_STATES; state = state + 1) begin : g_candidate
      localparam LTE = trellis_code(0, state);
      localparam CCSDS = trellis_code(1, state);
      localparam LTE_NEXT0 = trellis_next(LTE, state, 0);
      localparam LTE_NEXT1 = trellis_next(LTE, state, 1);
      localparam CCSDS_NEXT0 = trellis_next(CCSDS, state, 0);
      localparam CCSDS_NEXT1 = trellis_next(CCSDS, state, 1);
      localparam LTE_PARITY0 = trellis_parity(LTE, state, 0);
      localparam LTE_PARITY1 = trellis_parity(LTE, state, 1);
      localparam CCSDS_PARITY0 = trellis_parity(CCSDS, state, 0);
      localparam CCSDS_PARITY1 = trellis_parity(CCSDS, state, 1);

      wire [MW-1:0] beta_next0;
      wire [MW-1:0] beta_next1;
      wire parity0;
      wire parity1;
      wire [LW-1:0] alpha_wide;
      wire [LW-1:0] beta_wide0;
      wire [LW-1:0] beta_wide1;

      assign beta_next0 = (code == TF_CODE_CCSDS) ? llr_beta_s1[MW*CCSDS_NEXT0+:MW] : llr_beta_s1[MW*LTE_NEXT0+:MW];
      assign beta_next1 = (code == TF_CODE_CCSDS) ? llr_beta_s1[MW*CCSDS_NEXT1+:MW] : llr_beta_s1[MW*LTE_NEXT1+:MW];
      assign parity0 = (code == TF_CODE_CCSDS) ? (CCSDS_PARITY0 != 0) : (LTE_PARITY0 != 0);
      assign parity1 = (code == TF_CODE_CCSDS) ? (CCSDS_PARITY1 != 0) : (LTE_PARITY1 != 0);
      assign alpha_wide = {{(LW - MW) {llr_alpha_s1[MW*state+MW-1]}}, llr_alpha_s1[MW*state+:MW]};
      assign beta_wide0 = {{(LW - MW) {beta_next0[MW-1]}}, beta_next0};
      assign beta_wide1 = {{(LW - MW) {beta_next1[MW-1]}}, beta_next1};

      always @(posedge clk) begin
        if (enable) begin
          llr_node_0[LW*state+:LW] <= alpha_wide + beta_wide0 + (parity0 ? {LW{1'b0}} : llr_parity_gamma);
          llr_node_1[LW*state+:LW] <= alpha_wide + beta_wide1 + (parity1 ? {LW{1'b0}} : llr_parity_gamma);
        end
      end
    end
  endgenerate

  // max* trees
  genvar level;
  genvar node;
  generate
    for (level = 1; level <= 4; level = level + 1) begin : g_level
      localparam IN_BASE = 2 * TF_STATES - (2 * TF_STATES >> (level - 1));
      localparam OUT_BASE = 2 * TF_STATES - (2 * TF_STATES >> level);
      for (node = 0; node < (TF_STATES >> level); node = node + 1) begin : g_node
        wire [LW-1:0] result_0;
        wire [LW-1:0] result_1;

        tf_maxstar #(
            .WIDTH(LW),
            .MODULO(0),
            .REGISTERED(1)
        ) u_maxstar_0 (
            .clk(clk),
            .enable(enable),
            .correction(correction),
            .a(llr_node_0[LW*(IN_BASE+2*node)+:LW]),
            .b(llr_node_0[LW*(IN_BASE+2*node+1)+:LW]),
            .result(result_0)
        );

        tf_maxstar #(
            .WIDTH(LW),
            .MODULO(0),
            .REGISTERED(1)
        ) u_maxstar_1 (
            .clk(clk),
            .enable(enable),
            .correction(correction),
            .a(llr_node_1[LW*(IN_BASE+2*node)+:LW]),
            .b(llr_node_1[LW*(IN_BASE+2*node+1)+:LW]),
            .result(result_1)
        );

        always @(posedge clk) begin
          if (enable) begin
            llr_node_0[LW*(OUT_BASE+node)+:LW] <= result_0;
            llr_node_1[LW*(OUT_BASE+node)+:LW] <= result_1;
          end
        end
      end
    end
  endgenerate

  // The 8-state result leaves level 3 and waits out level 4
  reg [LW-1:0] llr_short_0_s9;
  reg [LW-1:0] llr_short_1_s9;
  reg [LW-1:0] llr_short_0_s10;
  reg [LW-1:0] llr_short_1_s10;

  always @(posedge clk) begin
    if (enable) begin
      llr_short_0_s9  <= llr_node_0[LW*(TREE_NODES-3)+:LW];
      llr_short_1_s9  <= llr_node_1[LW*(TREE_NODES-3)+:LW];
      llr_short_0_s10 <= llr_short_0_s9;
      llr_short_1_s10 <= llr_short_1_s9;
    end
  end

  wire [LW-1:0] llr_m0_s10;
  wire [LW-1:0] llr_m1_s10;

  assign llr_m0_s10 = (code == TF_CODE_CCSDS) ? llr_node_0[LW*(TREE_NODES-1)+:LW] : llr_short_0_s10;
  assign llr_m1_s10 = (code == TF_CODE_CCSDS) ? llr_node_1[LW*(TREE_NODES-1)+:LW] : llr_short_1_s10;

  // Raw extrinsic
  reg signed [15:0] llr_raw_s11;

  always @(posedge clk) begin
    if (enable) begin
      llr_raw_s11 <= {llr_m0_s10[LW-1], llr_m0_s10} - {llr_m1_s10[LW-1], llr_m1_s10};
    end
  end

  // Scale and a-posteriori LLR
  reg signed [21:0] llr_product_s12;
  reg signed [16:0] llr_full_s12;

  always @(posedge clk) begin
    if (enable) begin
      llr_product_s12 <= llr_raw_s11 * $signed({1'b0, scale});
      llr_full_s12 <= {llr_raw_s11[15], llr_raw_s11} + {{7{llr_a_s11[9]}}, llr_a_s11};
    end
  end

  // Rounding, saturation and decision
  wire signed [21:0] llr_rounded_s12 = (llr_product_s12 + 22'sd8) >>> 4;
  wire [8:0] llr_extrinsic_sat;
  wire [7:0] llr_export_sat;

  assign llr_extrinsic_sat = (llr_rounded_s12 > 22'sd255) ? 9'd255 :
      (llr_rounded_s12 < -22'sd255) ? -9'sd255 : llr_rounded_s12[8:0];
  assign llr_export_sat = (llr_full_s12 > 17'sd127) ? 8'd127 :
      (llr_full_s12 < -17'sd127) ? -8'sd127 : llr_full_s12[7:0];

  reg llr_valid_s13;
  reg [8:0] llr_extrinsic_s13;
  reg [7:0] llr_export_s13;
  reg llr_hard_s13;
  reg [7:0] llr_ls_s13;
  reg [TW-1:0] llr_tag_s13;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid_s13 <= 1'b0;
    end else if (enable) begin
      llr_valid_s13 <= llr_valid_side[12];
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      llr_extrinsic_s13 <= llr_extrinsic_sat;
      llr_export_s13 <= llr_export_sat;
      llr_hard_s13 <= llr_full_s12[16];
      llr_ls_s13 <= llr_side[12][TW+:8];
      llr_tag_s13 <= llr_side[12][TW-1:0];
    end
  end

  assign out_valid = llr_valid_s13;
  assign out_tag = llr_tag_s13;
  assign out_extrinsic = llr_extrinsic_s13;
  assign out_ls = llr_ls_s13;
  assign out_llr = llr_export_s13;
  assign out_hard = llr_hard_s13;

endmodule
