// Passive log of the results that tf_out takes from the engines and of their releases
module tf_tb_out_mon #(
    parameter ENGINES   = 4,
    parameter JOB_WIDTH = tf_tb_pkg::TF_JOB_WIDTH
) (
    input clk,
    input rst_n,

    input [          ENGINES-1:0] res_valid,
    input [          ENGINES-1:0] res_ready,
    input [ENGINES*JOB_WIDTH-1:0] res_job,
    input [        4*ENGINES-1:0] res_status,
    input [          ENGINES-1:0] res_release
);

  import tf_tb_pkg::*;

  // Index in out_ends of the result each engine holds until its release
  int held[ENGINES];

  // The ports hold random values until the first reset, so nothing is logged
  // before it.
  bit reset_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (held[engine]) held[engine] = -1;
      out_stray_releases = 0;
      reset_seen = 1;
    end else if (reset_seen) begin
      longint now;
      now = tf_tb_top.cycle;
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (res_release[engine]) begin
          if (held[engine] >= 0) out_ends[held[engine]].ended = now;
          else out_stray_releases++;
          held[engine] = -1;
        end

        if (res_valid[engine] && res_ready[engine]) begin
          out_end_t taken;
          bit data;
          taken.taken = now;
          taken.engine = engine;
          taken.status = int'(res_status[4*engine+:4]);
          taken.word = job_word_t'(res_job[JOB_WIDTH*engine+:JOB_WIDTH]);
          data = taken.status == TF_STATUS_OK || taken.status == TF_STATUS_CRC_FAIL;
          taken.ended = data ? -1 : now;
          if (data) held[engine] = out_ends.size();
          out_ends.push_back(taken);
        end
      end
    end
  end

endmodule

bind tf_out tf_tb_out_mon #(
    .ENGINES(ENGINES)
) u_tb_out_mon (
    .clk        (clk),
    .rst_n      (rst_n),
    .res_valid  (res_valid),
    .res_ready  (res_ready),
    .res_job    (res_job),
    .res_status (res_status),
    .res_release(res_release)
);
