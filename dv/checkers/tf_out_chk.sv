// Handshake and ordering rules for tf_out
module tf_out_chk #(
    parameter ENGINES = 4
) (
    input clk,
    input rst_n,

    input [ENGINES-1:0] res_valid,
    input [ENGINES-1:0] res_ready,
    input [ENGINES-1:0] res_release,

    input         out_wr_req_valid,
    input         dma_wr_req_ready,
    input [ 39:0] out_wr_req_addr,
    input [ 11:0] out_wr_req_beats,
    input [  2:0] out_wr_req_queue,
    input         out_wr_valid,
    input         dma_wr_ready,
    input [255:0] out_wr_data,
    input [ 31:0] out_wr_strb,
    input         out_wr_last,
    input         dma_wr_resp_valid,

    input        end_valid,
    input        end_ready,
    input [ 6:0] end_handle,
    input [ 3:0] end_status,
    input [ 4:0] end_half_iterations,
    input [31:0] end_cycles,

    input [9:0] outstanding,
    input       busy,
    input       job_abort
);

  // the queue of the job being written back is reset
  c_queue_reset_in_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) busy && $past(busy) && $rose(job_abort));

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_wr_req_valid && !dma_wr_req_ready |=> out_wr_req_valid && $stable(out_wr_req_addr) &&
      $stable(out_wr_req_beats) && $stable(out_wr_req_queue))
  else $error("tf_out write request dropped or changed before wr_req_ready");

  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_wr_valid && !dma_wr_ready |=> out_wr_valid && $stable(out_wr_data) &&
      $stable(out_wr_strb) && $stable(out_wr_last))
  else $error("tf_out write beat dropped or changed before wr_ready");

  a_beat_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) out_wr_valid |-> out_wr_strb != 32'd0)
  else $error("tf_out write beat without any strobe");

  a_end_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && !end_ready |=> end_valid && $stable(end_handle) && $stable(end_status) &&
      $stable(end_half_iterations) && $stable(end_cycles))
  else $error("tf_out end report dropped or changed before end_ready");

  // the end waits for every write response
  a_end_after_responses :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> outstanding == 10'd0 && !out_wr_req_valid && !out_wr_valid)
  else $error("tf_out end report with writes outstanding");

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_wr_resp_valid |-> outstanding != 10'd0 || (out_wr_req_valid && dma_wr_req_ready))
  else $error("tf_out got a write response it did not ask for");

  a_take_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(res_ready) && ((res_ready & ~res_valid) == 0))
  else $error("tf_out res_ready without res_valid or to two engines");

  a_take_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) |res_ready |-> !busy)
  else $error("tf_out took a second job");

  a_release_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(res_release))
  else $error("tf_out released two engines");

  // beats of each request, in request order
  int unsigned lengths[$];
  int unsigned beats_seen;
  bit last_wrong;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lengths.delete();
      beats_seen <= 0;
      last_wrong <= 1'b0;
    end else begin
      last_wrong <= 1'b0;
      if (out_wr_valid && dma_wr_ready) begin
        if (lengths.size() == 0 ||
            out_wr_last != (beats_seen + 1 == lengths[0])) begin
          last_wrong <= 1'b1;
        end
        if (out_wr_last) begin
          if (lengths.size() != 0) void'(lengths.pop_front());
          beats_seen <= 0;
        end else begin
          beats_seen <= beats_seen + 1;
        end
      end
      if (out_wr_req_valid && dma_wr_req_ready) begin
        lengths.push_back(out_wr_req_beats);
      end
    end
  end

  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !last_wrong)
  else $error("tf_out beat count or wr_last does not match its request");

endmodule

bind tf_out tf_out_chk #(
    .ENGINES(ENGINES)
) u_tf_out_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .res_valid          (res_valid),
    .res_ready          (res_ready),
    .res_release        (res_release),
    .out_wr_req_valid   (out_wr_req_valid),
    .dma_wr_req_ready   (dma_wr_req_ready),
    .out_wr_req_addr    (out_wr_req_addr),
    .out_wr_req_beats   (out_wr_req_beats),
    .out_wr_req_queue   (out_wr_req_queue),
    .out_wr_valid       (out_wr_valid),
    .dma_wr_ready       (dma_wr_ready),
    .out_wr_data        (out_wr_data),
    .out_wr_strb        (out_wr_strb),
    .out_wr_last        (out_wr_last),
    .dma_wr_resp_valid  (dma_wr_resp_valid),
    .end_valid          (end_valid),
    .end_ready          (end_ready),
    .end_handle         (end_handle),
    .end_status         (end_status),
    .end_half_iterations(end_half_iterations),
    .end_cycles         (end_cycles),
    .outstanding        (outstanding),
    .busy               (out_state != 3'd0),
    .job_abort          (qm_abort_mask[out_queue])
);
