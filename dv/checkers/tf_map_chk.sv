// Protocol and storage invariants of tf_map, bound into every instance
package tf_map_cover_pkg;
  // evaluations at 22 and 58, index {direction, level - 1, point}
  longint tree_hits[8];
  longint single_steps[2];
  bit reported;
endpackage

module tf_map_chk (
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic enable,
    input logic map_start,
    input logic map_busy,
    input logic map_done,
    input logic map_accept,
    input logic map_decoder_r,
    input logic map_code_r,
    input logic [1:0] map_correction_r,
    input logic [4:0] map_drain,
    input logic map_read_valid,
    input logic map_read_pair,
    input logic map_read_segment,
    input logic [10:0] map_read_step,
    input logic [1:0] map_out_valid,
    input logic [55:0] map_out_tag,
    input logic [207:0] map_beta_out,
    input logic bound_beta_read,
    input logic bound_alpha_read,
    input logic bound_beta_write,
    input logic bound_alpha_write,
    input logic bound_read_enable,
    input logic bound_write_enable,
    input logic [6:0] bound_read_address,
    input logic [6:0] bound_write_address,
    input logic side_write_0,
    input logic side_write_1,
    input logic side_read_0,
    input logic side_read_1,
    input logic [4:0] side_write_address,
    input logic [4:0] side_read_address_0,
    input logic [4:0] side_read_address_1,
    input logic beta_write_0,
    input logic beta_write_1,
    input logic beta_read_0,
    input logic beta_read_1,
    input logic [4:0] beta_write_address,
    input logic [4:0] beta_read_address_0,
    input logic [4:0] beta_read_address_1,
    input logic beta_acs_live,
    input logic alpha_acs_live,
    input logic [25:0] beta_acs_token,
    input logic [17:0] alpha_acs_token,
    input logic beta_mid_live,
    input logic alpha_mid_live,
    input logic [9:0] beta_first_a,
    input logic [7:0] beta_first_b,
    input logic [9:0] beta_second_a,
    input logic [7:0] beta_second_b,
    input logic [9:0] alpha_first_a,
    input logic [7:0] alpha_first_b,
    input logic [9:0] alpha_second_a,
    input logic [7:0] alpha_second_b,
    input logic [207:0] beta_metrics_in,
    input logic [207:0] beta_metrics_mid,
    input logic [207:0] alpha_metrics_in,
    input logic [207:0] alpha_metrics_mid
);

  `include "tf_defs.vh"
  `include "tf_trellis.vh"

  localparam int BOUND_DEPTH = 74;
  localparam int BANK_DEPTH = 32;
  localparam int MW = 13;
  localparam int X1 = 22;
  localparam int X2 = 58;
  // pair bit of the beta and alpha tokens
  localparam int BT_PAIR = 4;
  localparam int AT_PAIR = 4;

  wire beta_acs_pair = beta_acs_token[BT_PAIR];
  wire alpha_acs_pair = alpha_acs_token[AT_PAIR];

  // Window buffer words written and not yet read, per bank
  logic [BANK_DEPTH-1:0] side_pending_0;
  logic [BANK_DEPTH-1:0] side_pending_1;
  logic [BANK_DEPTH-1:0] beta_pending_0;
  logic [BANK_DEPTH-1:0] beta_pending_1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_pending_0 <= '0;
      side_pending_1 <= '0;
      beta_pending_0 <= '0;
      beta_pending_1 <= '0;
    end else begin
      if (side_read_0) side_pending_0[side_read_address_0] <= 1'b0;
      if (side_read_1) side_pending_1[side_read_address_1] <= 1'b0;
      if (beta_read_0) beta_pending_0[beta_read_address_0] <= 1'b0;
      if (beta_read_1) beta_pending_1[beta_read_address_1] <= 1'b0;
      if (side_write_0) side_pending_0[side_write_address] <= 1'b1;
      if (side_write_1) side_pending_1[side_write_address] <= 1'b1;
      if (beta_write_0) beta_pending_0[beta_write_address] <= 1'b1;
      if (beta_write_1) beta_pending_1[beta_write_address] <= 1'b1;
    end
  end

  // Half-iteration count of each decoder when a boundary word was written
  logic [7:0] decoder_pass[2];
  logic [7:0] bound_written[BOUND_DEPTH];
  logic [BOUND_DEPTH-1:0] bound_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoder_pass[0] <= 8'd1;
      decoder_pass[1] <= 8'd1;
      bound_valid <= '0;
    end else if (enable) begin
      if (map_done) decoder_pass[map_decoder_r] <= decoder_pass[map_decoder_r] + 8'd1;
      if (bound_write_enable && bound_write_address < BOUND_DEPTH) begin
        bound_written[bound_write_address] <= decoder_pass[map_decoder_r];
        bound_valid[bound_write_address]   <= 1'b1;
      end
    end
  end

  wire bound_read_fresh = bound_read_address < BOUND_DEPTH && bound_valid[bound_read_address] &&
      bound_written[bound_read_address] + 8'd1 == decoder_pass[map_decoder_r];

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Host side
  start_while_idle :
  assert property (map_start && !stall |-> !map_busy);
  read_while_busy :
  assert property (map_read_valid && !stall |-> map_busy);
  out_while_busy :
  assert property (map_out_valid != 2'b00 && !stall |-> map_busy);
  done_ends_busy :
  assert property (map_done && !stall |=> !map_busy);
  outputs_known :
  assert property (map_busy |-> !$isunknown({map_read_valid, map_out_valid, map_done}));
  read_known :
  assert property (map_read_valid |-> !$isunknown(
      {map_read_pair, map_read_segment, map_read_step}
  ));
  tag_known_0 :
  assert property (map_out_valid[0] |-> !$isunknown(map_out_tag[27:0]));
  tag_known_1 :
  assert property (map_out_valid[1] |-> !$isunknown(map_out_tag[55:28]));

  // A pair is the request of step t and t + 1, a result pair is lane 0 and 1
  pair_is_read :
  assert property (map_read_pair |-> map_read_valid);
  lane_1_with_lane_0 :
  assert property (map_out_valid != 2'b10);

  // A stalled cycle changes nothing
  frozen_in_stall :
  assert property (stall |=> $stable(
      {
        map_read_valid,
        map_read_pair,
        map_read_segment,
        map_read_step,
        map_out_valid,
        map_out_tag,
        map_busy,
        map_done
      }
  ));

  // The exported beta changes only at the end of a half-iteration
  export_beta_held :
  assert property (map_busy && !(enable && map_drain == 5'd1) |=> $stable(map_beta_out));

  // Boundary RAM ports
  one_bound_read :
  assert property (enable |-> !(bound_beta_read && bound_alpha_read));
  one_bound_write :
  assert property (enable |-> !(bound_beta_write && bound_alpha_write));
  bound_no_collision :
  assert property (bound_read_enable && bound_write_enable |-> bound_read_address != bound_write_address);
  bound_write_in_range :
  assert property (bound_write_enable |-> bound_write_address < BOUND_DEPTH);
  bound_read_previous :
  assert property (bound_read_enable |-> bound_read_fresh);

  // Window buffer: each word is written once and read once before reuse
  side_no_collision_0 :
  assert property (side_read_0 && side_write_0 |-> side_read_address_0 != side_write_address);
  side_no_collision_1 :
  assert property (side_read_1 && side_write_1 |-> side_read_address_1 != side_write_address);
  beta_no_collision_0 :
  assert property (beta_read_0 && beta_write_0 |-> beta_read_address_0 != beta_write_address);
  beta_no_collision_1 :
  assert property (beta_read_1 && beta_write_1 |-> beta_read_address_1 != beta_write_address);
  side_no_overwrite_0 :
  assert property (side_write_0 |-> !side_pending_0[side_write_address]);
  side_no_overwrite_1 :
  assert property (side_write_1 |-> !side_pending_1[side_write_address]);
  beta_no_overwrite_0 :
  assert property (beta_write_0 |-> !beta_pending_0[beta_write_address]);
  beta_no_overwrite_1 :
  assert property (beta_write_1 |-> !beta_pending_1[beta_write_address]);
  side_read_written_0 :
  assert property (side_read_0 |-> side_pending_0[side_read_address_0]);
  side_read_written_1 :
  assert property (side_read_1 |-> side_pending_1[side_read_address_1]);
  beta_read_written_0 :
  assert property (beta_read_0 |-> beta_pending_0[beta_read_address_0]);
  beta_read_written_1 :
  assert property (beta_read_1 |-> beta_pending_1[beta_read_address_1]);
  buffer_empty_at_done :
  assert property (map_done |-> {side_pending_0, side_pending_1, beta_pending_0, beta_pending_1} == '0);

  // Single steps, fed to the loop as a pair with an empty second step
  cover property (enable && beta_acs_live && !beta_acs_pair);
  cover property (enable && alpha_acs_live && !alpha_acs_pair);

  // Distances of the radix-4 tree. Level 1 is the radix-2 compare of the first
  // step of a pair on the source vector, level 2 that of the second step on
  // the off-loop vector, because the constant gamma of the other step cancels.
  // We rebuild both from the ports of the arrays.
  logic [9:0] beta_first_a_s6, alpha_first_a_s6;
  logic [7:0] beta_first_b_s6, alpha_first_b_s6;
  logic [9:0] beta_second_a_s[6:8], alpha_second_a_s[6:8];
  logic [7:0] beta_second_b_s[6:8], alpha_second_b_s[6:8];

  always_ff @(posedge clk) begin
    if (enable) begin
      beta_first_a_s6 <= beta_first_a;
      beta_first_b_s6 <= beta_first_b;
      alpha_first_a_s6 <= alpha_first_a;
      alpha_first_b_s6 <= alpha_first_b;
      beta_second_a_s[6] <= beta_second_a;
      beta_second_b_s[6] <= beta_second_b;
      alpha_second_a_s[6] <= alpha_second_a;
      alpha_second_b_s[6] <= alpha_second_b;
      for (int stage = 7; stage <= 8; stage++) begin
        beta_second_a_s[stage]  <= beta_second_a_s[stage-1];
        beta_second_b_s[stage]  <= beta_second_b_s[stage-1];
        alpha_second_a_s[stage] <= alpha_second_a_s[stage-1];
        alpha_second_b_s[stage] <= alpha_second_b_s[stage-1];
      end
    end
  end

  function automatic logic [MW-1:0] branch_metric(input logic [9:0] a, input logic [7:0] b,
                                                  input int label);
    case (label)
      0: return MW'($signed(a)) + MW'($signed(b));
      1: return MW'($signed(a));
      2: return MW'($signed(b));
      default: return '0;
    endcase
  endfunction

  // Bit mask of the distances 22 and 58 over the states in use: bit 0 for
  // 22, bit 1 for 58
  function automatic logic [1:0] step_distances(input logic [207:0] source, input logic [9:0] a,
                                                input logic [7:0] b, input bit backward,
                                                input logic code);
    logic [1:0] found;
    logic [MW-1:0] candidate[2];
    logic [MW-1:0] difference;
    int magnitude;
    int code_id;
    int from;
    int bit_u;
    int label;
    found   = 2'b00;
    code_id = code ? 1 : 0;
    for (int state = 0; state < (code ? 16 : 8); state++) begin
      for (int branch = 0; branch < 2; branch++) begin
        if (backward) begin
          from  = trellis_next(code_id, state, branch);
          label = 2 * branch + trellis_parity(code_id, state, branch);
        end else begin
          from  = trellis_previous(code_id, state, branch);
          bit_u = trellis_input(code_id, from, state);
          label = 2 * bit_u + trellis_parity(code_id, from, bit_u);
        end
        candidate[branch] = source[MW*from+:MW] + branch_metric(a, b, label);
      end
      difference = candidate[0] - candidate[1];
      magnitude  = difference[MW-1] ? int'(-difference) : int'(difference);
      if (magnitude == X1) found[0] = 1'b1;
      if (magnitude == X2) found[1] = 1'b1;
    end
    return found;
  endfunction

  wire best_fit = enable && map_correction_r[1];
  logic [1:0] beta_level_1;
  logic [1:0] beta_level_2;
  logic [1:0] alpha_level_1;
  logic [1:0] alpha_level_2;

  always_comb begin
    beta_level_1 =
        step_distances(beta_metrics_in, beta_first_a_s6, beta_first_b_s6, 1'b1, map_code_r);
    beta_level_2 =
        step_distances(beta_metrics_mid, beta_second_a_s[8], beta_second_b_s[8], 1'b1, map_code_r);
    alpha_level_1 =
        step_distances(alpha_metrics_in, alpha_first_a_s6, alpha_first_b_s6, 1'b0, map_code_r);
    alpha_level_2 = step_distances(alpha_metrics_mid, alpha_second_a_s[8], alpha_second_b_s[8],
                                   1'b0, map_code_r);
  end

  wire [7:0] tree_hit = {
    {2{best_fit && beta_mid_live}} & beta_level_2,
    {2{best_fit && beta_acs_live}} & beta_level_1,
    {2{best_fit && alpha_mid_live}} & alpha_level_2,
    {2{best_fit && alpha_acs_live}} & alpha_level_1
  };

  always @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < 8; index++) begin
        if (tree_hit[index]) tf_map_cover_pkg::tree_hits[index]++;
      end
      if (enable && beta_acs_live && !beta_acs_pair) tf_map_cover_pkg::single_steps[1]++;
      if (enable && alpha_acs_live && !alpha_acs_pair) tf_map_cover_pkg::single_steps[0]++;
    end
  end

  alpha_level_1_x1 :
  cover property (tree_hit[0]);
  alpha_level_1_x2 :
  cover property (tree_hit[1]);
  alpha_level_2_x1 :
  cover property (tree_hit[2]);
  alpha_level_2_x2 :
  cover property (tree_hit[3]);
  beta_level_1_x1 :
  cover property (tree_hit[4]);
  beta_level_1_x2 :
  cover property (tree_hit[5]);
  beta_level_2_x1 :
  cover property (tree_hit[6]);
  beta_level_2_x2 :
  cover property (tree_hit[7]);

  // One instance reports the totals; +cover_x1_x2 makes a missing point a failure
  final begin
    if (!tf_map_cover_pkg::reported) begin
      tf_map_cover_pkg::reported = 1;
      $display(
          "map tree best fit at 22 / 58: alpha level 1 %0d / %0d, level 2 %0d / %0d, beta level 1 %0d / %0d, level 2 %0d / %0d",
          tf_map_cover_pkg::tree_hits[0], tf_map_cover_pkg::tree_hits[1],
          tf_map_cover_pkg::tree_hits[2], tf_map_cover_pkg::tree_hits[3],
          tf_map_cover_pkg::tree_hits[4], tf_map_cover_pkg::tree_hits[5],
          tf_map_cover_pkg::tree_hits[6], tf_map_cover_pkg::tree_hits[7]);
      $display("map single steps: alpha %0d, beta %0d", tf_map_cover_pkg::single_steps[0],
               tf_map_cover_pkg::single_steps[1]);
      if ($test$plusargs("cover_x1_x2")) begin
        for (int index = 0; index < 8; index++) begin
          if (tf_map_cover_pkg::tree_hits[index] == 0) begin
            $display("FAIL map tree cover: point %0d never reached", index);
            break;
          end
        end
      end
    end
  end

endmodule

bind tf_map tf_map_chk u_map_chk (.*);
