// One MAP unit of the gate-level testbench, the netlist or the RTL
`timescale 1ns / 1ps
module tf_gate_map_slot #(
    parameter GATE = 1
) (
    input          clk,
    input          rst_n,
    input          map_start,
    input          map_decoder,
    input          map_first_pass,
    input          map_code,
    input  [  1:0] map_correction,
    input  [  4:0] map_scale,
    input  [ 10:0] map_length,
    input          map_unit_first,
    input  [207:0] map_alpha_in,
    output [207:0] map_alpha_out,
    input  [207:0] map_beta_in,
    output [207:0] map_beta_out,
    input          stall,
    output         map_read_valid,
    output         map_read_pair,
    output         map_read_segment,
    output [ 10:0] map_read_step,
    input  [ 15:0] map_read_ls,
    input  [ 17:0] map_read_la,
    input  [ 15:0] map_read_lp,
    input  [ 55:0] map_read_tag,
    output [  1:0] map_out_valid,
    output [ 55:0] map_out_tag,
    output [ 17:0] map_out_extrinsic,
    output [ 15:0] map_out_ls,
    output [ 15:0] map_out_llr,
    output [  1:0] map_out_hard,
    output         map_done,
    output         map_busy
);

  generate
    if (GATE) begin : g_netlist
      // The cell flops change in the active region of the clock edge, where
      // the testbench samples. Delaying the outputs by 10 ps gives the
      // testbench the values of the cycle before, as from the RTL.
      wire [207:0] map_alpha_out_gate;
      wire [207:0] map_beta_out_gate;
      wire map_read_valid_gate;
      wire map_read_pair_gate;
      wire map_read_segment_gate;
      wire [10:0] map_read_step_gate;
      wire [1:0] map_out_valid_gate;
      wire [55:0] map_out_tag_gate;
      wire [17:0] map_out_extrinsic_gate;
      wire [15:0] map_out_ls_gate;
      wire [15:0] map_out_llr_gate;
      wire [1:0] map_out_hard_gate;
      wire map_done_gate;
      wire map_busy_gate;

      assign #(0.01) map_alpha_out = map_alpha_out_gate;
      assign #(0.01) map_beta_out = map_beta_out_gate;
      assign #(0.01) map_read_valid = map_read_valid_gate;
      assign #(0.01) map_read_pair = map_read_pair_gate;
      assign #(0.01) map_read_segment = map_read_segment_gate;
      assign #(0.01) map_read_step = map_read_step_gate;
      assign #(0.01) map_out_valid = map_out_valid_gate;
      assign #(0.01) map_out_tag = map_out_tag_gate;
      assign #(0.01) map_out_extrinsic = map_out_extrinsic_gate;
      assign #(0.01) map_out_ls = map_out_ls_gate;
      assign #(0.01) map_out_llr = map_out_llr_gate;
      assign #(0.01) map_out_hard = map_out_hard_gate;
      assign #(0.01) map_done = map_done_gate;
      assign #(0.01) map_busy = map_busy_gate;

      tf_map_gate u_map (
          .clk(clk),
          .rst_n(rst_n),
          .map_start(map_start),
          .map_decoder(map_decoder),
          .map_first_pass(map_first_pass),
          .map_code(map_code),
          .map_correction(map_correction),
          .map_scale(map_scale),
          .map_length(map_length),
          .map_unit_first(map_unit_first),
          .map_alpha_in(map_alpha_in),
          .map_alpha_out(map_alpha_out_gate),
          .map_beta_in(map_beta_in),
          .map_beta_out(map_beta_out_gate),
          .stall(stall),
          .map_read_valid(map_read_valid_gate),
          .map_read_pair(map_read_pair_gate),
          .map_read_segment(map_read_segment_gate),
          .map_read_step(map_read_step_gate),
          .map_read_ls(map_read_ls),
          .map_read_la(map_read_la),
          .map_read_lp(map_read_lp),
          .map_read_tag(map_read_tag),
          .map_out_valid(map_out_valid_gate),
          .map_out_tag(map_out_tag_gate),
          .map_out_extrinsic(map_out_extrinsic_gate),
          .map_out_ls(map_out_ls_gate),
          .map_out_llr(map_out_llr_gate),
          .map_out_hard(map_out_hard_gate),
          .map_done(map_done_gate),
          .map_busy(map_busy_gate)
      );
    end else begin : g_rtl
      tf_map u_map (
          .clk(clk),
          .rst_n(rst_n),
          .map_start(map_start),
          .map_decoder(map_decoder),
          .map_first_pass(map_first_pass),
          .map_code(map_code),
          .map_correction(map_correction),
          .map_scale(map_scale),
          .map_length(map_length),
          .map_unit_first(map_unit_first),
          .map_alpha_in(map_alpha_in),
          .map_alpha_out(map_alpha_out),
          .map_beta_in(map_beta_in),
          .map_beta_out(map_beta_out),
          .stall(stall),
          .map_read_valid(map_read_valid),
          .map_read_pair(map_read_pair),
          .map_read_segment(map_read_segment),
          .map_read_step(map_read_step),
          .map_read_ls(map_read_ls),
          .map_read_la(map_read_la),
          .map_read_lp(map_read_lp),
          .map_read_tag(map_read_tag),
          .map_out_valid(map_out_valid),
          .map_out_tag(map_out_tag),
          .map_out_extrinsic(map_out_extrinsic),
          .map_out_ls(map_out_ls),
          .map_out_llr(map_out_llr),
          .map_out_hard(map_out_hard),
          .map_done(map_done),
          .map_busy(map_busy)
      );
    end
  endgenerate

endmodule
