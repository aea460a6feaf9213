// Handshake rules of the demap job unit and the grant rules of tf_dmp_arb
module tf_dmp_job_chk (
    input clk,
    input rst_n,

    input job_valid,
    input job_ready,
    input unit_busy,

    input         job_in_valid,
    input         job_in_ready,
    input [255:0] job_in_symbols,
    input [  2:0] job_in_count,
    input         job_in_last,

    input         dmp_rd_req_valid,
    input         dma_rd_req_ready,
    input [ 39:0] dmp_rd_req_addr,
    input [ 11:0] dmp_rd_req_beats,
    input         dmp_wr_req_valid,
    input         dma_wr_req_ready,
    input [ 39:0] dmp_wr_req_addr,
    input [ 11:0] dmp_wr_req_beats,
    input         dmp_wr_valid,
    input         dma_wr_ready,
    input [255:0] dmp_wr_data,
    input [ 31:0] dmp_wr_strb,
    input         dmp_wr_last,

    input        end_valid,
    input        end_ready,
    input [ 6:0] end_handle,
    input [ 3:0] end_status,
    input [31:0] end_cycles,

    input job_stop,
    input pack_emit,
    input [31:0] pack_strb,

    input       dma_rd_valid,
    input       job_out_valid,
    input [2:0] job_setup,
    input [7:0] qm_abort_mask
);

  a_ready_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_ready == !unit_busy)
  else $error("tf_dmp_job job_ready does not follow unit_busy");

  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n) job_in_valid && !job_in_ready |=>
      job_in_valid && $stable(
      {job_in_symbols, job_in_count, job_in_last}
  ))
  else $error("tf_dmp_job demapper group dropped or changed before it was taken");

  a_in_count :
  assert property (@(posedge clk) disable iff (!rst_n) job_in_valid |->
      (job_in_count != 3'd0 && job_in_count <= 3'd4))
  else $error("tf_dmp_job group of %0d symbols", job_in_count);

  a_rd_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) dmp_rd_req_valid && !dma_rd_req_ready |=>
      dmp_rd_req_valid && $stable(
      {dmp_rd_req_addr, dmp_rd_req_beats}
  ))
  else $error("tf_dmp_job read request dropped or changed before it was taken");

  a_rd_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n) dmp_rd_req_valid |->
      (dmp_rd_req_beats != 12'd0 && dmp_rd_req_beats <= 12'd256))
  else $error("tf_dmp_job read request of %0d beats", dmp_rd_req_beats);

  a_wr_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) dmp_wr_req_valid && !dma_wr_req_ready |=>
      dmp_wr_req_valid && $stable(
      {dmp_wr_req_addr, dmp_wr_req_beats}
  ))
  else $error("tf_dmp_job write request dropped or changed before it was taken");

  a_wr_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n) dmp_wr_req_valid |->
      (dmp_wr_req_beats != 12'd0 && dmp_wr_req_beats <= 12'd320))
  else $error("tf_dmp_job write request of %0d beats", dmp_wr_req_beats);

  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n) dmp_wr_valid && !dma_wr_ready |=>
      dmp_wr_valid && $stable(
      {dmp_wr_data, dmp_wr_strb, dmp_wr_last}
  ))
  else $error("tf_dmp_job write beat dropped or changed before it was taken");

  a_no_strobes_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) pack_emit && job_stop |-> pack_strb == 32'd0)
  else $error("tf_dmp_job writes bytes after the job stopped");

  a_end_held :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid && !end_ready |=>
      end_valid && $stable(
      {end_handle, end_status, end_cycles}
  ))
  else $error("tf_dmp_job end report dropped or changed before it was taken");

  a_end_busy :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> unit_busy)
  else $error("tf_dmp_job end report without a job");

  a_end_status :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |->
      (end_status == 4'd0 || end_status == 4'd4 || end_status == 4'd6 || end_status == 4'd7) &&
      (end_status == 4'd0 || end_cycles == 32'd0))
  else $error("tf_dmp_job end status %0d with %0d cycles", end_status, end_cycles);

  // The mutant proofs of job_last_chunk and job_last_out_beats assume the two
  // rules below.
  a_rd_beat_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) dma_rd_valid |->
      unit_busy && job_setup == 3'd0)
  else $error("tf_dmp_job read beat outside a job or during its setup");

  a_out_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_out_valid |->
      unit_busy && job_setup == 3'd0)
  else $error("tf_dmp_job demapper group outside a job or during its setup");

  // Abort of the job's queue seen in an earlier cycle, and requests still
  // held from before. The handle on the end port is the job's own.
  logic abort_seen;
  logic rd_req_held;
  logic wr_req_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_seen  <= 1'b0;
      rd_req_held <= 1'b0;
      wr_req_held <= 1'b0;
    end else begin
      if (job_valid && job_ready) abort_seen <= 1'b0;
      else if (unit_busy && qm_abort_mask[end_handle[6:4]]) abort_seen <= 1'b1;
      rd_req_held <= dmp_rd_req_valid && !dma_rd_req_ready;
      wr_req_held <= dmp_wr_req_valid && !dma_wr_req_ready;
    end
  end

  a_no_request_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort_seen |->
      !(dmp_rd_req_valid && !rd_req_held) && !(dmp_wr_req_valid && !wr_req_held))
  else $error("tf_dmp_job new read or write request after its queue's abort");

  a_abort_ends_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid && $past(
      !end_valid
  ) && abort_seen |-> end_status != 4'd0)
  else $error("tf_dmp_job ended OK after its queue's abort");

  a_no_job_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready |=> unit_busy)
  else $error("tf_dmp_job took a job without raising unit_busy");

endmodule

module tf_dmp_arb_chk (
    input clk,
    input rst_n,
    input load_in_valid,
    input dmp_in_valid,
    input dmp_in_ready,
    input [255:0] dmp_in_symbols,
    input [2:0] dmp_in_count,
    input [2:0] dmp_in_modulation,
    input [1:0] dmp_in_correction,
    input dmp_in_owner,
    input dmp_in_last,
    input arb_active,
    input arb_owner,
    input load_out_valid,
    input job_out_valid
);

  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n) dmp_in_valid && !dmp_in_ready |=>
      dmp_in_valid && $stable(
      {dmp_in_owner, dmp_in_symbols, dmp_in_count}
  ) && $stable(
      {dmp_in_modulation, dmp_in_correction, dmp_in_last}
  ))
  else $error("tf_dmp_arb demapper input changed before it was taken");

  a_owner_held :
  assert property (@(posedge clk) disable iff (!rst_n) arb_active |-> dmp_in_owner == arb_owner)
  else $error("tf_dmp_arb owner changed inside a grant");

  a_grant_ends_at_last :
  assert property (@(posedge clk) disable iff (!rst_n) dmp_in_valid && dmp_in_ready |=>
      arb_active == !$past(
      dmp_in_last
  ))
  else $error("tf_dmp_arb grant not ended exactly at the group with last");

  // load path first
  a_load_first :
  assert property (@(posedge clk) disable iff (!rst_n) !arb_active && load_in_valid |->
      dmp_in_owner == 1'b0)
  else $error("tf_dmp_arb demap job granted while the load path waited");

  a_one_output :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_out_valid && job_out_valid))
  else $error("tf_dmp_arb output group routed to both requesters");

endmodule

bind tf_dmp_job tf_dmp_job_chk u_tf_dmp_job_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_valid       (job_valid),
    .job_ready       (job_ready),
    .unit_busy       (unit_busy),
    .job_in_valid    (job_in_valid),
    .job_in_ready    (job_in_ready),
    .job_in_symbols  (job_in_symbols),
    .job_in_count    (job_in_count),
    .job_in_last     (job_in_last),
    .dmp_rd_req_valid(dmp_rd_req_valid),
    .dma_rd_req_ready(dma_rd_req_ready),
    .dmp_rd_req_addr (dmp_rd_req_addr),
    .dmp_rd_req_beats(dmp_rd_req_beats),
    .dmp_wr_req_valid(dmp_wr_req_valid),
    .dma_wr_req_ready(dma_wr_req_ready),
    .dmp_wr_req_addr (dmp_wr_req_addr),
    .dmp_wr_req_beats(dmp_wr_req_beats),
    .dmp_wr_valid    (dmp_wr_valid),
    .dma_wr_ready    (dma_wr_ready),
    .dmp_wr_data     (dmp_wr_data),
    .dmp_wr_strb     (dmp_wr_strb),
    .dmp_wr_last     (dmp_wr_last),
    .end_valid       (end_valid),
    .end_ready       (end_ready),
    .end_handle      (end_handle),
    .end_status      (end_status),
    .end_cycles      (end_cycles),
    .job_stop        (job_stop),
    .pack_emit       (pack_emit),
    .pack_strb       (pack_strb),
    .dma_rd_valid    (dma_rd_valid),
    .job_out_valid   (job_out_valid),
    .job_setup       (job_setup),
    .qm_abort_mask   (qm_abort_mask)
);

bind tf_dmp_arb tf_dmp_arb_chk u_tf_dmp_arb_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .load_in_valid    (load_in_valid),
    .dmp_in_valid     (dmp_in_valid),
    .dmp_in_ready     (dmp_in_ready),
    .dmp_in_symbols   (dmp_in_symbols),
    .dmp_in_count     (dmp_in_count),
    .dmp_in_modulation(dmp_in_modulation),
    .dmp_in_correction(dmp_in_correction),
    .dmp_in_owner     (dmp_in_owner),
    .dmp_in_last      (dmp_in_last),
    .arb_active       (arb_active),
    .arb_owner        (arb_owner),
    .load_out_valid   (load_out_valid),
    .job_out_valid    (job_out_valid)
);
