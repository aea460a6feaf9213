// Half-iteration numbering, CRC reads and the end handshake of tf_itc
module tf_itc_chk (
    input        clk,
    input        rst_n,
    input        itc_job_start,
    input        job_check,
    input        ilv_perm_known,
    input        ilv_perm_error,
    input        itc_half_start,
    input [ 4:0] itc_half,
    input [ 4:0] job_half_cap,
    input [13:0] job_k,
    input        itc_crc_read,
    input [ 9:0] itc_crc_chunk,
    input        itc_end_valid,
    input        itc_end_ready,
    input [ 1:0] itc_end_kind,
    input [ 4:0] itc_end_half,
    input        itc_pending,
    input [ 4:0] itc_pending_half,
    input        crc_done,
    input        pending_pass,
    input [ 2:0] itc_state,
    input        barrier
);

  a_half_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      itc_half_start |-> (itc_half >= 5'd1 && itc_half <= job_half_cap))
  else $error("tf_itc: half-iteration %0d started with cap %0d", itc_half, job_half_cap);

  a_crc_chunk_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      itc_crc_read |-> ({itc_crc_chunk, 4'd0} < job_k))
  else $error("tf_itc: CRC chunk %0d beyond K %0d", itc_crc_chunk, job_k);

  a_end_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      (itc_end_valid && !itc_end_ready) |=> (itc_end_valid && $stable(
      itc_end_kind
  ) && $stable(
      itc_end_half
  )))
  else $error("tf_itc: end dropped or changed before it was taken");

  a_delivered_half_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (itc_end_valid && itc_end_kind == 2'd0) |-> (itc_end_half >= 5'd1 && itc_end_half <= job_half_cap))
  else $error("tf_itc: delivered half-iteration %0d with cap %0d", itc_end_half, job_half_cap);

  // The scan of h reads K/16 chunks while h + 1 runs, and must end before
  // the barrier of h + 1, or that barrier waits for the verdict.
  a_crc_scan_before_barrier :
  assert property (@(posedge clk) disable iff (!rst_n)
      (itc_state == 3'd2 && barrier) |-> !itc_pending)
  else
    $error(
        "tf_itc: barrier of half-iteration %0d reached before the CRC verdict of %0d",
        itc_half,
        itc_pending_half
    );

  // A QPP job ends OK or CRC_FAIL only after tf_ilv found its pair to
  // permute. The verdict flags keep the previous job's value until the start
  // of this job's first half-iteration has been taken.
  bit half_started;
  bit pair_good;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_started <= 1'b0;
      pair_good <= 1'b0;
    end else if (itc_job_start) begin
      half_started <= 1'b0;
      pair_good <= 1'b0;
    end else begin
      if (itc_half_start) half_started <= 1'b1;
      if (half_started && !itc_half_start && ilv_perm_known && !ilv_perm_error) pair_good <= 1'b1;
    end
  end

  a_qpp_end_judged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (itc_end_valid && itc_end_kind == 2'd0 && job_check) |-> pair_good)
  else $error("tf_itc: QPP job ended with its results before its pair was found to permute");

  // the CRC passes on the first half-iteration and ends the job
  c_crc_pass_first_half :
  cover property (@(posedge clk) disable iff (!rst_n)
      itc_pending && crc_done && pending_pass && itc_pending_half == 5'd1);

endmodule

bind tf_itc tf_itc_chk u_tf_itc_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .itc_job_start   (itc_job_start),
    .job_check       (job_check),
    .ilv_perm_known  (ilv_perm_known),
    .ilv_perm_error  (ilv_perm_error),
    .itc_half_start  (itc_half_start),
    .itc_half        (itc_half),
    .job_half_cap    (job_half_cap),
    .job_k           (job_k),
    .itc_crc_read    (itc_crc_read),
    .itc_crc_chunk   (itc_crc_chunk),
    .itc_end_valid   (itc_end_valid),
    .itc_end_ready   (itc_end_ready),
    .itc_end_kind    (itc_end_kind),
    .itc_end_half    (itc_end_half),
    .itc_pending     (itc_pending),
    .itc_pending_half(itc_pending_half),
    .crc_done        (crc_done),
    .pending_pass    (pending_pass),
    .itc_state       (itc_state),
    .barrier         (barrier)
);
