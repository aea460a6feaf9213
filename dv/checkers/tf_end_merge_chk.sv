// Grant rules of the end report merge
module tf_end_merge_chk #(
    parameter SOURCES = 3
) (
    input               clk,
    input               rst_n,
    input [SOURCES-1:0] src_end_valid,
    input [SOURCES-1:0] src_end_ready,
    input               end_valid,
    input               end_ready
);

  a_one_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(src_end_ready))
  else $error("tf_end_merge hands one report to two sources");

  a_ready_to_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (src_end_ready & ~src_end_valid) == '0)
  else $error("tf_end_merge takes a report from a source that offers none");

  a_taken_when_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) (|src_end_ready) == (end_valid && end_ready))
  else $error("tf_end_merge source ready does not match the merged handshake");

  a_valid_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (|src_end_valid) |-> end_valid)
  else $error("tf_end_merge idle while a source waits");

  // a waiting source is passed over at most once by every other source
  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_fair
      int passed;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) passed <= 0;
        else if (!src_end_valid[source] || src_end_ready[source]) passed <= 0;
        else if (|src_end_ready) passed <= passed + 1;
      end

      a_fair :
      assert property (@(posedge clk) disable iff (!rst_n) passed <= SOURCES - 1)
      else $error("tf_end_merge source %0d passed over %0d times", source, passed);
    end
  endgenerate

endmodule

bind tf_end_merge tf_end_merge_chk #(
    .SOURCES(SOURCES)
) u_tf_end_merge_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .src_end_valid(src_end_valid),
    .src_end_ready(src_end_ready),
    .end_valid    (end_valid),
    .end_ready    (end_ready)
);
