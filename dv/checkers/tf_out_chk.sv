// Handshake and ordering rules for tf_out
module tf_out_chk #(
    parameter ENGINES = 4,
    parameter RING_ROWS = 256,
    parameter RING_ADDR_WIDTH = 8
) (
    input clk,
    input rst_n,

    input [ENGINES-1:0] res_valid,
    input [ENGINES-1:0] res_ready,
    input [ENGINES-1:0] res_release,
    input [ENGINES-1:0] res_release_wait,
    input [ENGINES-1:0] res_holding,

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
    input [31:0] end_used_cycles,

    input [7:0] outstanding,
    input [6:0] end_outstanding,
    input       busy,
    input       job_abort,

    // jobs, reads and the row ring
    input       records_full,
    input [1:0] job_valid,
    input       read_busy,
    input       read_slot,
    input       export_start,
    input       read_start,
    input       job_done,
    input       beat_push,
    input       beat_room,
    input       hold_load,
    input       hold_full,
    input       hard_row_load,
    input       hard_row_full,
    input       write_waiting,
    input       ring_stalled,
    input       ring_write_enable,
    input [4*RING_ADDR_WIDTH-1:0] ring_write_rows,
    input       ring_read_enable,
    input [RING_ADDR_WIDTH-1:0] ring_read_row,
    input [RING_ADDR_WIDTH:0] ring_allocated,
    input [RING_ADDR_WIDTH:0] ring_free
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
      $stable(end_half_iterations) && $stable(end_cycles) && $stable(end_used_cycles))
  else $error("tf_out end report dropped or changed before end_ready");

  a_end_used_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && (end_status == 4'd0 || end_status == 4'd1) |-> end_used_cycles == end_cycles)
  else $error("tf_out end with results uses %0d cycles, record %0d", end_used_cycles, end_cycles);

  // the end waits for every write response of its job
  a_end_after_responses :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> end_outstanding == 7'd0)
  else $error("tf_out end report with writes of the job outstanding");

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_wr_resp_valid |-> outstanding != 8'd0 || (out_wr_req_valid && dma_wr_req_ready))
  else $error("tf_out got a write response it did not ask for");

  a_take_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(res_ready) && ((res_ready & ~res_valid) == 0))
  else $error("tf_out res_ready without res_valid or to two engines");

  // results are read one job at a time, into a free record
  a_take_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) |res_ready |-> !read_busy && !records_full)
  else $error("tf_out took a job while reading another or without a free record");

  a_read_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) read_start |-> !read_busy)
  else $error("tf_out_read started while busy");

  a_release_while_reading :
  assert property (@(posedge clk) disable iff (!rst_n) |res_release |-> read_busy)
  else $error("tf_out released an engine outside a read");

  a_job_done_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |-> !out_wr_req_valid)
  else $error("tf_out_write finished a job with its request pending");

  // room is reserved for every beat in flight and every gathered word
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_room)
  else $error("tf_out beat pushed into a full beat FIFO");

  a_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n) hold_load |-> !hold_full)
  else $error("tf_out_read gathered word overwrote a held one");

  a_hard_row_room :
  assert property (@(posedge clk) disable iff (!rst_n) hard_row_load |-> !hard_row_full)
  else $error("tf_out_read hard row overwrote a held one");

  // ring occupancy and the rows written and read, lane by lane
  wire [RING_ADDR_WIDTH:0] ring_used = ring_allocated - ring_free;

  a_ring_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) ring_used <= RING_ROWS)
  else $error("tf_out row ring holds more than %0d rows", RING_ROWS);

  bit [3:0] ring_filled[RING_ROWS];
  bit [3:0] write_outside;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      logic [RING_ADDR_WIDTH-1:0] place;
      place = ring_write_rows[RING_ADDR_WIDTH*lane+:RING_ADDR_WIDTH] - ring_free[RING_ADDR_WIDTH-1:0];
      write_outside[lane] = ring_write_enable && ring_used != RING_ROWS &&
          {1'b0, place} >= ring_used;
    end
  end

  a_ring_write_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) write_outside == 4'd0)
  else $error("tf_out ring write outside the allocated rows");

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (ring_filled[row]) ring_filled[row] <= 4'd0;
    end else begin
      if (ring_read_enable) ring_filled[ring_read_row] <= 4'd0;
      if (ring_write_enable) begin
        for (int lane = 0; lane < 4; lane++) begin
          ring_filled[ring_write_rows[RING_ADDR_WIDTH*lane+:RING_ADDR_WIDTH]][lane] <= 1'b1;
        end
      end
    end
  end

  a_ring_read_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_read_enable |-> ring_filled[ring_read_row] != 4'd0)
  else $error("tf_out reads ring row %0d before it is written", ring_read_row);

  // a job is read while the writes of the one before are still going
  c_read_beside_writes :
  cover property (@(posedge clk) disable iff (!rst_n) read_start && write_waiting);

  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) ring_stalled);

  // an exporting engine is released, then beats go out before its job ends
  logic [1:0] export_released;
  bit         export_reading;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      export_released <= 2'd0;
      export_reading  <= 1'b0;
    end else begin
      if (export_start) export_reading <= 1'b1;
      else if (read_start) export_reading <= 1'b0;
      for (int slot = 0; slot < 2; slot++) begin
        if (!job_valid[slot]) export_released[slot] <= 1'b0;
      end
      if (|res_release && export_reading) export_released[read_slot] <= 1'b1;
    end
  end

  c_export_release_before_writes :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_wr_valid && dma_wr_ready && |(export_released & job_valid));

  c_release_wait :
  cover property (@(posedge clk) disable iff (!rst_n) |res_release_wait);

  // only a held result can make the next job of its engine wait
  a_release_wait_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (res_release_wait & ~(res_valid | res_holding)) == 0)
  else $error("tf_out sees a release wait on an engine without a held result");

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
    .ENGINES        (ENGINES),
    .RING_ROWS      (TF_OUT_RING_ROWS),
    .RING_ADDR_WIDTH(RING_ADDR_WIDTH)
) u_tf_out_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .res_valid          (res_valid),
    .res_ready          (res_ready),
    .res_release        (res_release),
    .res_release_wait   (res_release_wait),
    .res_holding        ({ENGINES{read_busy && !job_released[read_slot]}} &
                         (ENGINES'(1) << read_engine)),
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
    .end_used_cycles    (end_used_cycles),
    .outstanding        (job_outstanding[0] + job_outstanding[1]),
    .end_outstanding    (job_outstanding[end_slot]),
    .busy               (|job_valid),
    .job_abort          (qm_abort_mask[job_handle[end_slot][6:4]] && job_valid[end_slot]),
    .records_full       (&job_valid),
    .job_valid          (job_valid),
    .read_busy          (read_busy),
    .read_slot          (read_slot),
    .export_start       (u_read.read_start && u_read.read_export),
    .read_start         (take && take_data),
    .job_done           (job_done),
    .beat_push          (u_write.beat_valid_s2),
    .beat_room          (u_write.beat_fifo_ready),
    .hold_load          (u_read.llr_word_end_s1),
    .hold_full          (u_read.hold_valid_low || (u_read.hold_valid_high && !u_read.write_high)),
    .hard_row_load      (u_read.hard_word_end_s1),
    .hard_row_full      (u_read.hard_row_valid && !u_read.write_hard),
    .write_waiting      (|(job_valid & job_data & ~job_issued) || job_outstanding[end_slot] != 0),
    .ring_stalled       (u_read.read_busy && u_read.hard_allocated && !u_read.llr_reads_done &&
                         !u_read.tile_allocated && !u_read.tile_allocate),
    .ring_write_enable  (ring_write_enable),
    .ring_write_rows    (ring_write_address),
    .ring_read_enable   (ring_read_enable),
    .ring_read_row      (ring_read_address),
    .ring_allocated     (u_read.ring_allocated),
    .ring_free          (ring_free)
);
