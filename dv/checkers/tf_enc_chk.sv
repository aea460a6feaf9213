// Handshake, ordering and end rules for tf_enc and its packer and table check
module tf_enc_chk (
    input clk,
    input rst_n,

    input job_valid,
    input job_ready,
    input unit_busy,

    input        enc_rd_req_valid,
    input        dma_rd_req_ready,
    input [39:0] enc_rd_req_addr,
    input [11:0] enc_rd_req_beats,
    input [ 2:0] enc_rd_req_queue,
    input        dma_rd_valid,
    input        enc_rd_ready,
    input        dma_rd_last,

    input         enc_wr_req_valid,
    input         dma_wr_req_ready,
    input [ 39:0] enc_wr_req_addr,
    input [ 11:0] enc_wr_req_beats,
    input [  2:0] enc_wr_req_queue,
    input         enc_wr_valid,
    input         dma_wr_ready,
    input [255:0] enc_wr_data,
    input [ 31:0] enc_wr_strb,
    input         enc_wr_last,
    input         dma_wr_resp_valid,
    input         enc_wr_resp_ready,

    input        end_valid,
    input        end_ready,
    input [ 6:0] end_handle,
    input [ 3:0] end_status,
    input [ 4:0] end_half_iterations,
    input [31:0] end_cycles,
    input [31:0] end_used_cycles,

    input [ 3:0] reads_pending,
    input [ 3:0] responses_pending,
    input [12:0] piece_left,
    input        fault,
    input        verdict_ready,
    input [19:0] job_e
);

  a_take_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_ready |-> !unit_busy)
  else $error("tf_enc offers job_ready while it holds a job");

  a_busy_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready |=> unit_busy)
  else $error("tf_enc took a job without raising unit_busy");

  a_read_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_rd_req_valid && !dma_rd_req_ready |=> enc_rd_req_valid && $stable(
      enc_rd_req_addr
  ) && $stable(
      enc_rd_req_beats
  ) && $stable(
      enc_rd_req_queue
  ))
  else $error("tf_enc read request dropped or changed before rd_req_ready");

  a_write_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_wr_req_valid && !dma_wr_req_ready |=> enc_wr_req_valid && $stable(
      enc_wr_req_addr
  ) && $stable(
      enc_wr_req_beats
  ) && $stable(
      enc_wr_req_queue
  ))
  else $error("tf_enc write request dropped or changed before wr_req_ready");

  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_wr_valid && !dma_wr_ready |=> enc_wr_valid && $stable(
      enc_wr_data
  ) && $stable(
      enc_wr_strb
  ) && $stable(
      enc_wr_last
  ))
  else $error("tf_enc write beat dropped or changed before wr_ready");

  a_end_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && !end_ready |=> end_valid && $stable(
      end_handle
  ) && $stable(
      end_status
  ) && $stable(
      end_half_iterations
  ) && $stable(
      end_cycles
  ) && $stable(
      end_used_cycles
  ))
  else $error("tf_enc end report dropped or changed before end_ready");

  // the end waits for every read beat and write response
  a_end_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> reads_pending == 4'd0 && responses_pending == 4'd0 && piece_left == 13'd0 &&
      !enc_rd_req_valid && !enc_wr_req_valid && !enc_wr_valid && unit_busy)
  else $error("tf_enc end offered with transactions open");

  a_end_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> end_half_iterations == 5'd0 && (end_status == 4'd0 || end_cycles == 32'd0) &&
      (end_status != 4'd0 || end_cycles == end_used_cycles) &&
      end_status inside {4'd0, 4'd3, 4'd4, 4'd6, 4'd7})
  else $error("tf_enc end report with a wrong status, half-iteration or cycle count");

  a_write_after_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) enc_wr_req_valid |-> verdict_ready)
  else $error("tf_enc wrote before the permutation verdict");

  a_zero_strobes_after_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_wr_valid && enc_wr_strb == 32'd0 |-> fault)
  else $error("tf_enc sent an empty beat in a job without a fault");

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_wr_resp_valid && enc_wr_resp_ready |-> responses_pending != 4'd0)
  else $error("tf_enc got a write response it did not ask for");

  a_read_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_rd_valid && enc_rd_ready |-> reads_pending != 4'd0)
  else $error("tf_enc took a read beat it did not ask for");

  // beats of each request, and of the job, against the request lengths and E
  int unsigned lengths[$];
  int unsigned beats_seen;
  int unsigned job_beats;
  int unsigned job_requests;
  bit last_wrong;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lengths.delete();
      beats_seen <= 0;
      job_beats <= 0;
      job_requests <= 0;
      last_wrong <= 1'b0;
    end else begin
      last_wrong <= 1'b0;
      if (enc_wr_valid && dma_wr_ready) begin
        if (lengths.size() == 0 || enc_wr_last != (beats_seen + 1 == lengths[0])) begin
          last_wrong <= 1'b1;
        end
        if (enc_wr_last) begin
          if (lengths.size() != 0) void'(lengths.pop_front());
          beats_seen <= 0;
        end else begin
          beats_seen <= beats_seen + 1;
        end
      end

      if (enc_wr_req_valid && dma_wr_req_ready) begin
        lengths.push_back(enc_wr_req_beats);
        job_beats <= job_beats + enc_wr_req_beats;
        job_requests <= job_requests + 1;
      end

      if (end_valid && end_ready) begin
        job_beats <= 0;
        job_requests <= 0;
      end
    end
  end

  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !last_wrong)
  else $error("tf_enc beat count or wr_last does not match its request");

  a_ok_writes_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && end_status == 4'd0 |-> job_beats == (job_e + 20'd255) / 256)
  else $error("tf_enc ended OK without requesting every output beat");

  a_table_writes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && end_status == 4'd3 |-> job_requests == 0)
  else $error("tf_enc ended TABLE after issuing a write");

endmodule

module tf_enc_pack_chk (
    input clk,
    input rst_n,
    input pack_start,
    input pack_stop,
    input pack_done,
    input fifo_push,
    input fifo_in_ready,
    input [19:0] remaining,
    input [19:0] pack_length
);

  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_in_ready)
  else $error("tf_enc_pack pushed a beat into a full FIFO");

  a_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) pack_done && !pack_start |=> pack_done)
  else $error("tf_enc_pack dropped pack_done within a job");

  a_remaining_falls :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      pack_start
  ) && !$past(
      pack_stop
  ) |-> remaining <= $past(
      remaining
  ))
  else $error("tf_enc_pack bit count went up within a job");

  a_remaining_starts_at_e :
  assert property (@(posedge clk) disable iff (!rst_n) pack_start |=> remaining == $past(
      pack_length
  ))
  else $error("tf_enc_pack did not start its count at E");

endmodule

module tf_enc_table_chk (
    input       clk,
    input       rst_n,
    input [1:0] table_state,
    input [7:0] mark_valid_s1,
    input [7:0] mark_valid_s2,
    input       table_valid,
    input       table_ready
);

  localparam [1:0] STATE_VERIFY = 2'd3;

  a_verify_after_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_state == STATE_VERIFY |-> mark_valid_s1 == 8'd0 && mark_valid_s2 == 8'd0)
  else $error("tf_enc_table verifies while marks are in flight");

  a_entries_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) table_valid |-> table_ready)
  else $error("tf_enc_table got entries while clearing or verifying");

endmodule

bind tf_enc tf_enc_chk u_tf_enc_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .job_valid          (job_valid),
    .job_ready          (job_ready),
    .unit_busy          (unit_busy),
    .enc_rd_req_valid   (enc_rd_req_valid),
    .dma_rd_req_ready   (dma_rd_req_ready),
    .enc_rd_req_addr    (enc_rd_req_addr),
    .enc_rd_req_beats   (enc_rd_req_beats),
    .enc_rd_req_queue   (enc_rd_req_queue),
    .dma_rd_valid       (dma_rd_valid),
    .enc_rd_ready       (enc_rd_ready),
    .dma_rd_last        (dma_rd_last),
    .enc_wr_req_valid   (enc_wr_req_valid),
    .dma_wr_req_ready   (dma_wr_req_ready),
    .enc_wr_req_addr    (enc_wr_req_addr),
    .enc_wr_req_beats   (enc_wr_req_beats),
    .enc_wr_req_queue   (enc_wr_req_queue),
    .enc_wr_valid       (enc_wr_valid),
    .dma_wr_ready       (dma_wr_ready),
    .enc_wr_data        (enc_wr_data),
    .enc_wr_strb        (enc_wr_strb),
    .enc_wr_last        (enc_wr_last),
    .dma_wr_resp_valid  (dma_wr_resp_valid),
    .enc_wr_resp_ready  (enc_wr_resp_ready),
    .end_valid          (end_valid),
    .end_ready          (end_ready),
    .end_handle         (end_handle),
    .end_status         (end_status),
    .end_half_iterations(end_half_iterations),
    .end_cycles         (end_cycles),
    .end_used_cycles    (end_used_cycles),
    .reads_pending      (reads_pending),
    .responses_pending  (responses_pending),
    .piece_left         (piece_left),
    .fault              (fault),
    .verdict_ready      (verdict_ready),
    .job_e              (job_e)
);

bind tf_enc_pack tf_enc_pack_chk u_tf_enc_pack_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .pack_start   (pack_start),
    .pack_stop    (pack_stop),
    .pack_done    (pack_done),
    .fifo_push    (fifo_push),
    .fifo_in_ready(fifo_in_ready),
    .remaining    (remaining),
    .pack_length  (pack_length)
);

bind tf_enc_table tf_enc_table_chk u_tf_enc_table_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .table_state  (table_state),
    .mark_valid_s1(mark_valid_s1),
    .mark_valid_s2(mark_valid_s2),
    .table_valid  (table_valid),
    .table_ready  (table_ready)
);
