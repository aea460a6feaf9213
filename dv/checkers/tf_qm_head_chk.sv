// Head and descriptor store rules for tf_qm_head
module tf_qm_head_chk #(
    parameter FIFO_DEPTH  = 4,
    parameter COUNT_WIDTH = $clog2(FIFO_DEPTH + 1)
) (
    input                     clk,
    input                     rst_n,
    input [              7:0] qm_abort_mask,
    input [              7:0] sch_head_pop,
    input [              7:0] qm_head_valid,
    input [          8*3-1:0] head_fifo_free,
    input [          8*2-1:0] qm_head_state_flat,
    input [8*COUNT_WIDTH-1:0] qm_store_count_flat,
    input [              7:0] qm_store_request,
    input [              7:0] qm_store_grant,
    input                     qm_store_read,
    input [              2:0] qm_store_read_queue
);

  localparam [1:0] HEAD_EMPTY = 2'd0;
  localparam [1:0] HEAD_ARRIVING = 2'd2;

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      qm_store_grant
  ) && (qm_store_read == (qm_store_grant != 8'd0)) &&
      ((qm_store_grant & ~qm_store_request) == 8'd0))
  else $error("tf_qm_head store grant %b for requests %b", qm_store_grant, qm_store_request);

  genvar q;
  generate
    for (q = 0; q < 8; q = q + 1) begin : g_queue
      wire [1:0] state = qm_head_state_flat[2*q+:2];
      wire [COUNT_WIDTH-1:0] stored = qm_store_count_flat[COUNT_WIDTH*q+:COUNT_WIDTH];
      wire [2:0] free = head_fifo_free[3*q+:3];
      wire [3:0] held = {1'b0, free} + 4'(stored) + 4'(state != HEAD_EMPTY);

      // every job of the handle FIFO has its descriptor in the head or the store
      a_descriptors_match :
      assert property (@(posedge clk) disable iff (!rst_n) held == 4'(FIFO_DEPTH) && state != 2'd3)
      else
        $error(
            "tf_qm_head queue %0d holds %0d descriptors for %0d jobs",
            q,
            4'(stored) + 4'(state != HEAD_EMPTY),
            4'(FIFO_DEPTH) - {1'b0, free}
        );

      // an open queue never waits for its descriptor
      a_open_head_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          !qm_abort_mask[q] && free != 3'(FIFO_DEPTH) |-> state != HEAD_EMPTY)
      else $error("tf_qm_head queue %0d has a job but no descriptor at its head", q);

      a_sch_refill_first :
      assert property (@(posedge clk) disable iff (!rst_n)
          sch_head_pop[q] && qm_store_request[q] |-> qm_store_grant[q])
      else $error("tf_qm_head refill of queue %0d deferred behind a pop", q);

      a_arriving_was_read :
      assert property (@(posedge clk) disable iff (!rst_n) state == HEAD_ARRIVING |-> $past(
          qm_store_read && qm_store_read_queue == q
      ))
      else $error("tf_qm_head queue %0d shows a store word it did not read", q);
    end
  endgenerate

endmodule

bind tf_qm_head tf_qm_head_chk #(
    .FIFO_DEPTH(FIFO_DEPTH)
) u_tf_qm_head_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .qm_abort_mask      (qm_abort_mask),
    .sch_head_pop       (sch_head_pop),
    .qm_head_valid      (qm_head_valid),
    .head_fifo_free     (head_fifo_free),
    .qm_head_state_flat (qm_head_state_flat),
    .qm_store_count_flat(qm_store_count_flat),
    .qm_store_request   (qm_store_request),
    .qm_store_grant     (qm_store_grant),
    .qm_store_read      (qm_store_read),
    .qm_store_read_queue(qm_store_read_queue)
);
