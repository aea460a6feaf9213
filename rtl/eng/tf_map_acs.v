// Radix-4 add-compare-select array of 16 states for one recursion direction.
// Stage 1 compares the first step of a pair and looks up its correction, and
// stage 2 compares the second step with both corrections as operands. The two
// segments alternate through the loop, and metrics_mid is the first step alone.
module tf_map_acs #(
    parameter BACKWARD = 0
) (
    input          clk,
    input          enable,
    input          code,
    input  [  1:0] correction,
    input  [  9:0] first_a,
    input  [  7:0] first_b,
    input  [  9:0] second_a,
    input  [  7:0] second_b,
    input          init,
    input  [207:0] init_metrics,
    output [207:0] metrics_in,
    output [207:0] metrics_mid,
    output [207:0] metrics
);

  `include "tf_defs.vh"
  `include "tf_trellis.vh"
  `include "tf_correction.vh"

  // source state of a radix-2 candidate
  function integer acs_source_state;
    input integer code_id;
    input integer state_id;
    input integer branch;
    if (BACKWARD) acs_source_state = trellis_next(code_id, state_id, branch);
    else acs_source_state = trellis_previous(code_id, state_id, branch);
  endfunction

  // branch label {u, p} of a radix-2 candidate
  function integer acs_label;
    input integer code_id;
    input integer state_id;
    input integer branch;
    integer from;
    integer bit_u;
    begin
      from = acs_source_state(code_id, state_id, branch);
      if (BACKWARD) acs_label = 2 * branch + trellis_parity(code_id, state_id, branch);
      else begin
        bit_u = trellis_input(code_id, from, state_id);
        acs_label = 2 * bit_u + trellis_parity(code_id, from, bit_u);
      end
    end
  endfunction

  // Weight of A (bit 1) or B (bit 0) in gamma(label) - gamma(other), as -1,
  // 0 or 1. A branch metric holds A when u is 0 and B when p is 0, so
  // gamma(3) is 0.
  function integer acs_weight;
    input integer label_id;
    input integer other_id;
    input integer label_bit;
    acs_weight = ((other_id >> label_bit) & 1) - ((label_id >> label_bit) & 1);
  endfunction

  localparam MW = TF_METRIC_WIDTH;
  localparam LABELS = 4;
  localparam CLIP_WIDTH = 6;
  localparam [CLIP_WIDTH-1:0] CLIP_MAX = {CLIP_WIDTH{1'b1}};
  localparam OFFSET_WIDTH = 4;

  // branch metrics

  wire [MW-1:0] first_a_wide = {{(MW - 10) {first_a[9]}}, first_a};
  wire [MW-1:0] first_b_wide = {{(MW - 8) {first_b[7]}}, first_b};
  wire [MW-1:0] second_a_wide = {{(MW - 10) {second_a[9]}}, second_a};
  wire [MW-1:0] second_b_wide = {{(MW - 8) {second_b[7]}}, second_b};

  // The first step is registered as gammas and gamma differences, so stage 1
  // adds none. The second step waits one cycle as raw A and B and is formed
  // while the pair is in stage 1.
  reg [MW-1:0] first_gamma_s0[0:LABELS-1];
  reg [MW-1:0] first_diff_s0[0:LABELS*LABELS-1];
  reg [MW-1:0] second_a_s0;
  reg [MW-1:0] second_b_s0;
  reg [MW-1:0] second_gamma_s1[0:LABELS-1];
  reg [MW-1:0] second_diff_s1[0:LABELS*LABELS-1];

  wire [MW-1:0] first_term_a[0:2];
  wire [MW-1:0] first_term_b[0:2];
  wire [MW-1:0] second_term_a[0:2];
  wire [MW-1:0] second_term_b[0:2];

  assign first_term_a[0]  = -first_a_wide;
  assign first_term_a[1]  = {MW{1'b0}};
  assign first_term_a[2]  = first_a_wide;
  assign first_term_b[0]  = -first_b_wide;
  assign first_term_b[1]  = {MW{1'b0}};
  assign first_term_b[2]  = first_b_wide;
  assign second_term_a[0] = -second_a_s0;
  assign second_term_a[1] = {MW{1'b0}};
  assign second_term_a[2] = second_a_s0;
  assign second_term_b[0] = -second_b_s0;
  assign second_term_b[1] = {MW{1'b0}};
  assign second_term_b[2] = second_b_s0;

  genvar label;
  genvar other;
  generate
    for (label = 0; label < LABELS; label = label + 1) begin : g_gamma
      localparam WEIGHT_A = acs_weight(label, 3, 1);
      localparam WEIGHT_B = acs_weight(label, 3, 0);

      always @(posedge clk) begin
        if (enable) begin
          first_gamma_s0[label]  <= first_term_a[WEIGHT_A+1] + first_term_b[WEIGHT_B+1];
          second_gamma_s1[label] <= second_term_a[WEIGHT_A+1] + second_term_b[WEIGHT_B+1];
        end
      end

      for (other = 0; other < LABELS; other = other + 1) begin : g_diff
        localparam DIFF_A = acs_weight(label, other, 1);
        localparam DIFF_B = acs_weight(label, other, 0);

        always @(posedge clk) begin
          if (enable) begin
            first_diff_s0[LABELS*label+other] <= first_term_a[DIFF_A+1] + first_term_b[DIFF_B+1];
            second_diff_s1[LABELS*label+other] <= second_term_a[DIFF_A+1] + second_term_b[DIFF_B+1];
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (enable) begin
      second_a_s0 <= second_a_wide;
      second_b_s0 <= second_b_wide;
    end
  end

  // stage 1, first step and its correction

  reg [MW*TF_STATES-1:0] acs_metric;
  wire [MW*TF_STATES-1:0] acs_source;
  reg [MW*TF_STATES-1:0] step_larger_s1;
  reg [OFFSET_WIDTH*TF_STATES-1:0] step_offset_s1;
  reg [MW*TF_STATES-1:0] acs_middle;
  wire [MW*TF_STATES-1:0] acs_result;

  assign acs_source = init ? init_metrics : acs_metric;

  genvar state;
  generate
    for (state = 0; state < TF_STATES; state = state + 1) begin : g_first
      localparam LTE = trellis_code(0, state);
      localparam CCSDS = trellis_code(1, state);

      localparam LTE_FROM0 = acs_source_state(LTE, state, 0);
      localparam LTE_FROM1 = acs_source_state(LTE, state, 1);
      localparam CCSDS_FROM0 = acs_source_state(CCSDS, state, 0);
      localparam CCSDS_FROM1 = acs_source_state(CCSDS, state, 1);
      localparam LTE_LABEL0 = acs_label(LTE, state, 0);
      localparam LTE_LABEL1 = acs_label(LTE, state, 1);
      localparam CCSDS_LABEL0 = acs_label(CCSDS, state, 0);
      localparam CCSDS_LABEL1 = acs_label(CCSDS, state, 1);

      wire ccsds = (code == TF_CODE_CCSDS);
      wire [MW-1:0] source0 = ccsds ? acs_source[MW*CCSDS_FROM0+:MW] : acs_source[MW*LTE_FROM0+:MW];
      wire [MW-1:0] source1 = ccsds ? acs_source[MW*CCSDS_FROM1+:MW] : acs_source[MW*LTE_FROM1+:MW];
      wire [MW-1:0] gamma0 = ccsds ? first_gamma_s0[CCSDS_LABEL0] : first_gamma_s0[LTE_LABEL0];
      wire [MW-1:0] gamma1 = ccsds ? first_gamma_s0[CCSDS_LABEL1] : first_gamma_s0[LTE_LABEL1];
      wire [MW-1:0] gamma_diff01 = ccsds ? first_diff_s0[LABELS*CCSDS_LABEL0+CCSDS_LABEL1] :
          first_diff_s0[LABELS*LTE_LABEL0+LTE_LABEL1];
      wire [MW-1:0] gamma_diff10 = ccsds ? first_diff_s0[LABELS*CCSDS_LABEL1+CCSDS_LABEL0] :
          first_diff_s0[LABELS*LTE_LABEL1+LTE_LABEL0];

      // We take both wrapped differences straight from the sources, each as
      // one three-operand sum, so the compare does not wait for the candidates.
      wire [MW-1:0] candidate0 = source0 + gamma0;
      wire [MW-1:0] candidate1 = source1 + gamma1;
      wire [MW-1:0] diff01 = source0 - source1 + gamma_diff01;
      wire [MW-1:0] diff10 = source1 - source0 + gamma_diff10;

      wire first_larger = ~diff01[MW-1];
      wire [MW-1:0] magnitude = first_larger ? diff01 : diff10;
      wire [CLIP_WIDTH-1:0] distance = |magnitude[MW-1:CLIP_WIDTH] ? CLIP_MAX :
          magnitude[CLIP_WIDTH-1:0];
      wire [OFFSET_WIDTH-1:0] offset = correction_offset(correction, distance);

      always @(posedge clk) begin
        if (enable) begin
          step_larger_s1[MW*state+:MW] <= first_larger ? candidate0 : candidate1;
          step_offset_s1[OFFSET_WIDTH*state+:OFFSET_WIDTH] <= offset;
        end
      end
    end
  endgenerate

  // stage 2, second step and both corrections

  generate
    for (state = 0; state < TF_STATES; state = state + 1) begin : g_second
      localparam LTE = trellis_code(0, state);
      localparam CCSDS = trellis_code(1, state);

      localparam LTE_FROM0 = acs_source_state(LTE, state, 0);
      localparam LTE_FROM1 = acs_source_state(LTE, state, 1);
      localparam CCSDS_FROM0 = acs_source_state(CCSDS, state, 0);
      localparam CCSDS_FROM1 = acs_source_state(CCSDS, state, 1);
      localparam LTE_LABEL0 = acs_label(LTE, state, 0);
      localparam LTE_LABEL1 = acs_label(LTE, state, 1);
      localparam CCSDS_LABEL0 = acs_label(CCSDS, state, 0);
      localparam CCSDS_LABEL1 = acs_label(CCSDS, state, 1);

      wire ccsds = (code == TF_CODE_CCSDS);
      wire [MW-1:0] larger0 = ccsds ? step_larger_s1[MW*CCSDS_FROM0+:MW] :
          step_larger_s1[MW*LTE_FROM0+:MW];
      wire [MW-1:0] larger1 = ccsds ? step_larger_s1[MW*CCSDS_FROM1+:MW] :
          step_larger_s1[MW*LTE_FROM1+:MW];
      wire [OFFSET_WIDTH-1:0] offset0 = ccsds ?
          step_offset_s1[OFFSET_WIDTH*CCSDS_FROM0+:OFFSET_WIDTH] :
          step_offset_s1[OFFSET_WIDTH*LTE_FROM0+:OFFSET_WIDTH];
      wire [OFFSET_WIDTH-1:0] offset1 = ccsds ?
          step_offset_s1[OFFSET_WIDTH*CCSDS_FROM1+:OFFSET_WIDTH] :
          step_offset_s1[OFFSET_WIDTH*LTE_FROM1+:OFFSET_WIDTH];
      wire [MW-1:0] gamma0 = ccsds ? second_gamma_s1[CCSDS_LABEL0] : second_gamma_s1[LTE_LABEL0];
      wire [MW-1:0] gamma1 = ccsds ? second_gamma_s1[CCSDS_LABEL1] : second_gamma_s1[LTE_LABEL1];
      wire [MW-1:0] gamma_diff01 = ccsds ? second_diff_s1[LABELS*CCSDS_LABEL0+CCSDS_LABEL1] :
          second_diff_s1[LABELS*LTE_LABEL0+LTE_LABEL1];
      wire [MW-1:0] gamma_diff10 = ccsds ? second_diff_s1[LABELS*CCSDS_LABEL1+CCSDS_LABEL0] :
          second_diff_s1[LABELS*LTE_LABEL1+LTE_LABEL0];

      wire [MW-1:0] offset0_wide = {{(MW - OFFSET_WIDTH) {1'b0}}, offset0};
      wire [MW-1:0] offset1_wide = {{(MW - OFFSET_WIDTH) {1'b0}}, offset1};

      // The level-1 corrections enter the wrapped differences as operands,
      // so the compare sees exactly the corrected intermediate metrics.
      wire [MW-1:0] candidate0 = larger0 + offset0_wide + gamma0;
      wire [MW-1:0] candidate1 = larger1 + offset1_wide + gamma1;
      wire [MW-1:0] diff01 = larger0 - larger1 + offset0_wide - offset1_wide + gamma_diff01;
      wire [MW-1:0] diff10 = larger1 - larger0 + offset1_wide - offset0_wide + gamma_diff10;

      wire second_larger = ~diff01[MW-1];
      wire [MW-1:0] larger = second_larger ? candidate0 : candidate1;
      wire [MW-1:0] magnitude = second_larger ? diff01 : diff10;
      wire [CLIP_WIDTH-1:0] distance = |magnitude[MW-1:CLIP_WIDTH] ? CLIP_MAX :
          magnitude[CLIP_WIDTH-1:0];
      wire [OFFSET_WIDTH-1:0] offset = correction_offset(correction, distance);

      // We add the late correction to the low bits only and let their carry
      // pick the upper bits or their increment, so no full-width add follows
      // the select.
      wire [OFFSET_WIDTH:0] low_sum = {1'b0, larger[OFFSET_WIDTH-1:0]} + {1'b0, offset};
      wire [MW-OFFSET_WIDTH-1:0] upper = larger[MW-1:OFFSET_WIDTH];
      wire [MW-OFFSET_WIDTH-1:0] upper_carry = upper + 1'b1;

      assign acs_result[MW*state+:MW] = {
        low_sum[OFFSET_WIDTH] ? upper_carry : upper, low_sum[OFFSET_WIDTH-1:0]
      };

      // intermediate vector beside the loop
      always @(posedge clk) begin
        if (enable) begin
          acs_middle[MW*state+:MW] <= step_larger_s1[MW*state+:MW] +
              {{(MW - OFFSET_WIDTH) {1'b0}}, step_offset_s1[OFFSET_WIDTH*state+:OFFSET_WIDTH]};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (enable) begin
      acs_metric <= acs_result;
    end
  end

  assign metrics_in  = acs_source;
  assign metrics_mid = acs_middle;
  assign metrics     = acs_metric;

endmodule
