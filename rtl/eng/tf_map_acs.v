// Add-compare-select array of 16 states for one recursion direction. Stage 1
// adds the branch metrics and compares the wrapped candidates, and stage 2
// adds the correction, so a result returns to stage 1 two cycles after it
// left. The two segments of the unit alternate cycle by cycle, one in each
// stage. In the 8-state code states 8 to 15 carry values that never reach
// states 0 to 7.
module tf_map_acs #(
    parameter BACKWARD = 0
) (
    input          clk,
    input          enable,
    input          code,
    input  [  1:0] correction,
    input          init,
    input  [207:0] init_metrics,
    input  [  9:0] gamma_a,
    input  [  7:0] gamma_b,
    input  [ 10:0] gamma_ab,
    output [207:0] metrics_in,
    output [207:0] metrics
);

  `include "tf_defs.vh"
  `include "tf_trellis.vh"

  // Source state of a candidate. Backwards it is the next state, forwards the
  // predecessor whose oldest cell holds branch.
  function integer acs_source_state;
    input integer code_id;
    input integer state_id;
    input integer branch;
    if (BACKWARD) acs_source_state = trellis_next(code_id, state_id, branch);
    else acs_source_state = trellis_previous(code_id, state_id, branch);
  endfunction

  // branch label {u, p} of a candidate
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

  localparam MW = TF_METRIC_WIDTH;

  reg  [MW*TF_STATES-1:0] acs_metric;
  wire [MW*TF_STATES-1:0] acs_source;
  wire [MW*TF_STATES-1:0] acs_result;
  wire [          MW-1:0] acs_gamma  [0:3];

  // branch metric by {u, p}
  assign acs_gamma[0] = {{(MW - 11) {gamma_ab[10]}}, gamma_ab};
  assign acs_gamma[1] = {{(MW - 10) {gamma_a[9]}}, gamma_a};
  assign acs_gamma[2] = {{(MW - 8) {gamma_b[7]}}, gamma_b};
  assign acs_gamma[3] = {MW{1'b0}};

  assign acs_source   = init ? init_metrics : acs_metric;

  genvar state;
  generate
    for (state = 0; state < TF_STATES; state = state + 1) begin : g_state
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

      wire [MW-1:0] candidate0;
      wire [MW-1:0] candidate1;

      assign candidate0 = (code == TF_CODE_CCSDS) ?
          acs_source[MW*CCSDS_FROM0+:MW] + acs_gamma[CCSDS_LABEL0] :
          acs_source[MW*LTE_FROM0+:MW] + acs_gamma[LTE_LABEL0];
      assign candidate1 = (code == TF_CODE_CCSDS) ?
          acs_source[MW*CCSDS_FROM1+:MW] + acs_gamma[CCSDS_LABEL1] :
          acs_source[MW*LTE_FROM1+:MW] + acs_gamma[LTE_LABEL1];

      tf_maxstar #(
          .WIDTH(MW),
          .MODULO(1),
          .REGISTERED(1)
      ) u_maxstar (
          .clk(clk),
          .enable(enable),
          .correction(correction),
          .a(candidate0),
          .b(candidate1),
          .result(acs_result[MW*state+:MW])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (enable) begin
      acs_metric <= acs_result;
    end
  end

  assign metrics_in = acs_source;
  assign metrics = acs_metric;

endmodule
