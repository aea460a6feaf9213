// Beta vector at the end of the block, from the tail bits
module tf_map_tail (
    input          clk,
    input          rst_n,
    input          tail_start,
    input          tail_code,
    input  [ 31:0] tail_ls,
    input  [ 31:0] tail_lp,
    output [207:0] tail_beta,
    output         tail_valid
);

  `include "tf_defs.vh"
  `include "tf_trellis.vh"

  localparam MW = TF_METRIC_WIDTH;
  localparam VW = TF_METRIC_VECTOR_WIDTH;
  localparam [MW-1:0] KNOWN_OTHER = (1 << MW) - TF_KNOWN_STATE_OFFSET;

  // We step back from the known state at time K + n, one tail step per cycle.
  // Every state has a single branch with feedback 0, so no max* is needed.
  reg tail_busy;
  reg tail_done;
  reg tail_code_r;
  reg [1:0] tail_step;
  reg [VW-1:0] tail_metric;
  reg [31:0] tail_ls_r;
  reg [31:0] tail_lp_r;

  // tail branch metrics
  wire [7:0] step_ls = tail_ls_r[8*tail_step+:8];
  wire [7:0] step_lp = tail_lp_r[8*tail_step+:8];
  wire [MW-1:0] gamma_a = {{(MW - 8) {step_ls[7]}}, step_ls};
  wire [MW-1:0] gamma_b = {{(MW - 8) {step_lp[7]}}, step_lp};
  wire [VW-1:0] tail_next;

  genvar state;
  generate
    for (state = 0; state < TF_STATES; state = state + 1) begin : g_state
      localparam LTE = trellis_code(0, state);
      localparam CCSDS = trellis_code(1, state);
      localparam LTE_U = trellis_feedback(LTE, state);
      localparam CCSDS_U = trellis_feedback(CCSDS, state);
      localparam LTE_NEXT = trellis_next(LTE, state, LTE_U);
      localparam CCSDS_NEXT = trellis_next(CCSDS, state, CCSDS_U);
      localparam LTE_PARITY = trellis_parity(LTE, state, LTE_U);
      localparam CCSDS_PARITY = trellis_parity(CCSDS, state, CCSDS_U);

      wire [MW-1:0] ccsds_branch = ((CCSDS_U == 0) ? gamma_a : {MW{1'b0}}) + ((CCSDS_PARITY == 0) ? gamma_b : {MW{1'b0}});

      // states 8 to 15 stay 0 in the 8-state code
      if (state >= 8) begin : g_unused
        assign tail_next[MW*state+:MW] = (tail_code_r == TF_CODE_CCSDS) ?
            tail_metric[MW*CCSDS_NEXT+:MW] + ccsds_branch : {MW{1'b0}};
      end else begin : g_used
        wire [MW-1:0] lte_branch = ((LTE_U == 0) ? gamma_a : {MW{1'b0}}) + ((LTE_PARITY == 0) ? gamma_b : {MW{1'b0}});

        assign tail_next[MW*state+:MW] = (tail_code_r == TF_CODE_CCSDS) ?
            tail_metric[MW*CCSDS_NEXT+:MW] + ccsds_branch :
            tail_metric[MW*LTE_NEXT+:MW] + lte_branch;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_busy   <= 1'b0;
      tail_done   <= 1'b0;
      tail_code_r <= TF_CODE_LTE;
      tail_step   <= 2'd0;
    end else if (tail_start) begin
      tail_busy   <= 1'b1;
      tail_done   <= 1'b0;
      tail_code_r <= tail_code;
      tail_step   <= (tail_code == TF_CODE_CCSDS) ? 2'd3 : 2'd2;
    end else if (tail_busy) begin
      tail_step <= tail_step - 2'd1;
      if (tail_step == 2'd0) begin
        tail_busy <= 1'b0;
        tail_done <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (tail_start) begin
      tail_metric <= {{(TF_STATES - 1) {KNOWN_OTHER}}, {MW{1'b0}}};
      tail_ls_r   <= tail_ls;
      tail_lp_r   <= tail_lp;
    end else if (tail_busy) begin
      tail_metric <= tail_next;
    end
  end

  assign tail_beta  = tail_metric;
  assign tail_valid = tail_done;

endmodule
