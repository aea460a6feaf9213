// Lockstep and lanes of the MAP units, slot use, preemption cancels and the result-buffer release handshake
package tf_eng_cover_pkg;
  longint reset_in_decode;
  longint reset_mid_iteration;
  bit reported;
endpackage

module tf_eng_chk (
    input        clk,
    input        rst_n,
    input        stall,
    input [ 7:0] map_read_valid,
    input [ 7:0] map_read_pair,
    input [ 7:0] map_read_segment,
    input [87:0] map_read_step,
    input [15:0] map_out_valid,
    input [10:0] eng_length,
    input [ 7:0] map_done,
    input [ 7:0] map_busy,
    input        itc_half_start,
    input [ 1:0] eng_slot_busy,
    input [ 1:0] eng_slot_started,
    input        cancel_valid,
    input        cancel_slot,
    input        eng_cancel_ready,
    input        job_valid,
    input        job_ready,
    input        job_slot,
    input [ 1:0] slot_loaded,
    input        table_load_valid,
    input        table_load_slot,
    input        load_valid,
    input        load_slot,
    input        seq_running,
    input        seq_slot,
    input [15:0] ilv_result_valid,
    input        result_copy,
    input        eng_held,
    input        eng_hold,
    input        eng_hold_copy,
    input        res_valid,
    input        res_ready,
    input        res_slot,
    input [ 3:0] res_status,
    input [ 4:0] res_half_iterations,
    input [31:0] res_cycles,
    input        res_release,
    input        seq_decoding,
    input        job_abort,
    input [ 9:0] res_llr_addr,
    input [31:0] llr_enable,
    input [31:0] llr_write_enable
);

  // lockstep
  genvar unit;
  generate
    for (unit = 1; unit < 8; unit = unit + 1) begin : g_unit
      a_read_lockstep :
      assert property (@(posedge clk) disable iff (!rst_n)
          map_read_valid[unit] == map_read_valid[0] &&
          (!map_read_valid[0] || (map_read_pair[unit] == map_read_pair[0] &&
                                  map_read_segment[unit] == map_read_segment[0] &&
                                  map_read_step[11*unit+:11] == map_read_step[10:0])))
      else $error("tf_eng: MAP unit %0d read request differs from unit 0", unit);

      a_out_lockstep :
      assert property (@(posedge clk) disable iff (!rst_n)
          map_out_valid[2*unit+:2] == map_out_valid[1:0] && map_done[unit] == map_done[0] &&
          map_busy[unit] == map_busy[0])
      else $error("tf_eng: MAP unit %0d output, done or busy differs from unit 0", unit);
    end
  endgenerate

  // lane 1 carries the upper step of a pair and never comes alone
  a_out_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n) map_out_valid[1] |-> map_out_valid[0])
  else $error("tf_eng: MAP output on lane 1 without lane 0");

  // both steps of a request lie inside the sub-block
  a_read_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_read_valid[0] |-> ({1'b0, map_read_step[10:0]} + {11'd0, map_read_pair[0]} <
                             {1'b0, eng_length}))
  else
    $error(
        "tf_eng: read of step %0d (pair %0d) beyond the sub-block of %0d steps",
        map_read_step[10:0],
        map_read_pair[0],
        eng_length
    );

  // pairs across two slot words, and single steps
  c_pair_straddles_words :
  cover property (@(posedge clk) disable iff (!rst_n)
      !stall && map_read_valid[0] && map_read_pair[0] && map_read_step[2:0] == 3'd7);

  c_single_step :
  cover property (@(posedge clk) disable iff (!rst_n)
      !stall && map_read_valid[0] && !map_read_pair[0]);

  // a half-iteration starts on idle units only
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (itc_half_start && !stall) |-> !map_busy[0])
  else $error("tf_eng: half-iteration started while the MAP units are busy");

  // a started slot is busy, and a half-iteration runs only in a started slot
  a_started_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (eng_slot_started & ~eng_slot_busy) == 2'b00)
  else $error("tf_eng: slot started but not busy");

  a_half_in_started_slot :
  assert property (@(posedge clk) disable iff (!rst_n) itc_half_start |-> eng_slot_started[seq_slot])
  else $error("tf_eng: half-iteration of a slot that is not marked started");

  // the slot being decoded is never loaded
  a_load_other_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid |-> !(seq_running && load_slot == seq_slot))
  else $error("tf_eng: load into slot %0d while it is decoded", load_slot);

  // cancel
  wire       cancel_take = cancel_valid && eng_cancel_ready;
  wire       job_take = job_valid && job_ready;
  reg  [1:0] table_issued;
  reg  [1:0] cancelled;

  // table loads asked of tf_ilv and cancels, per slot, until the next dispatch
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_issued <= 2'b00;
      cancelled <= 2'b00;
    end else begin
      if (table_load_valid) table_issued[table_load_slot] <= 1'b1;
      if (cancel_take) cancelled[cancel_slot] <= 1'b1;
      if (job_take) begin
        table_issued[job_slot] <= 1'b0;
        cancelled[job_slot] <= 1'b0;
      end
    end
  end

  a_cancel_unstarted :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_take |-> (eng_slot_busy[cancel_slot] && !eng_slot_started[cancel_slot]))
  else $error("tf_eng: cancel of slot %0d, which is free or started", cancel_slot);

  a_cancel_no_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_take |-> !(table_issued[cancel_slot] ||
                        (table_load_valid && table_load_slot == cancel_slot)))
  else $error("tf_eng: cancel of slot %0d after its table load was issued", cancel_slot);

  // From the cycle after the cancel to the next dispatch, the slot stays free
  // and ignores load ends.
  a_cancelled_stays_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((eng_slot_busy | eng_slot_started | slot_loaded) & cancelled) == 2'b00)
  else $error("tf_eng: cancelled slot busy, started or loaded before a new dispatch");

  a_cancelled_no_res :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> !cancelled[res_slot])
  else $error("tf_eng: res reports the cancelled job of slot %0d", res_slot);

  // result handshake
  a_no_write_to_held_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((|ilv_result_valid) && eng_hold) |-> (result_copy != eng_hold_copy))
  else $error("tf_eng: result write into copy %0d that tf_out has not released", eng_hold_copy);

  a_res_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      (res_valid && !res_ready) |=> (res_valid && $stable(
      res_status
  ) && $stable(
      res_half_iterations
  ) && $stable(
      res_cycles
  )))
  else $error("tf_eng: res dropped or changed before res_ready");

  // the queue of the running job is reset while it decodes, and mid-iteration
  c_queue_reset_in_decode :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_running && $past(seq_running) && $rose(job_abort));

  c_queue_reset_mid_iteration :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_decoding && $past(seq_decoding) && map_busy[0] && $rose(job_abort));

  // hits of both points over all engines; +cover_queue_reset_mid makes a miss a failure
  logic running_before;
  logic decoding_before;
  logic abort_before;

  always @(posedge clk) begin
    running_before  <= seq_running;
    decoding_before <= seq_decoding;
    abort_before    <= job_abort;
    if (rst_n && job_abort && !abort_before) begin
      if (seq_running && running_before) tf_eng_cover_pkg::reset_in_decode++;
      if (seq_decoding && decoding_before && map_busy[0]) tf_eng_cover_pkg::reset_mid_iteration++;
    end
  end

  final begin
    if (!tf_eng_cover_pkg::reported) begin
      tf_eng_cover_pkg::reported = 1;
      $display("queue reset of a running job: %0d in decode, %0d mid-iteration",
               tf_eng_cover_pkg::reset_in_decode, tf_eng_cover_pkg::reset_mid_iteration);
      if ($test$plusargs("cover_queue_reset_mid") && (tf_eng_cover_pkg::reset_in_decode == 0 ||
                                                       tf_eng_cover_pkg::reset_mid_iteration == 0))
        $display("FAIL c_queue_reset_in_decode or c_queue_reset_mid_iteration never hit");
    end
  end

  // An export read of tf_out reads both half-banks of every bank of the held copy
  // in one cycle. Bit 16 c + 2 b + h is half-bank h of bank b in copy c, and tf_out
  // moves to the next pair address in the cycle after each LLR read it takes.
  wire [31:0] llr_read = llr_enable & ~llr_write_enable;
  wire [15:0] held_llr_read = eng_hold_copy ? llr_read[31:16] : llr_read[15:0];

  c_export_both_halves :
  cover property (@(posedge clk) disable iff (!rst_n)
      eng_held && (&held_llr_read) ##1 res_llr_addr != $past(res_llr_addr));

  a_one_result_out :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> !eng_held)
  else $error("tf_eng: res offered while an earlier result is held");

  a_release_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) res_release |-> eng_held)
  else $error("tf_eng: res_release without a held result");

endmodule

bind tf_eng tf_eng_chk u_tf_eng_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .stall              (stall),
    .map_read_valid     (map_read_valid),
    .map_read_pair      (map_read_pair),
    .map_read_segment   (map_read_segment),
    .map_read_step      (map_read_step),
    .map_out_valid      (map_out_valid),
    .eng_length         (eng_length),
    .map_done           (map_done),
    .map_busy           (map_busy),
    .itc_half_start     (itc_half_start),
    .eng_slot_busy      (eng_slot_busy),
    .eng_slot_started   (eng_slot_started),
    .cancel_valid       (cancel_valid),
    .cancel_slot        (cancel_slot),
    .eng_cancel_ready   (eng_cancel_ready),
    .job_valid          (job_valid),
    .job_ready          (job_ready),
    .job_slot           (job_slot),
    .slot_loaded        (slot_loaded),
    .table_load_valid   (table_load_valid),
    .table_load_slot    (table_load_slot),
    .load_valid         (load_valid),
    .load_slot          (load_slot),
    .seq_running        (seq_state != 3'd0),
    .seq_slot           (seq_slot),
    .ilv_result_valid   (ilv_result_valid),
    .result_copy        (eng_copy_base ^ ~itc_half[0]),
    .eng_held           (eng_held),
    .eng_hold           (eng_hold),
    .eng_hold_copy      (eng_hold_copy),
    .res_valid          (res_valid),
    .res_ready          (res_ready),
    .res_slot           (res_slot),
    .res_status         (res_status),
    .res_half_iterations(res_half_iterations),
    .res_cycles         (res_cycles),
    .res_release        (res_release),
    .seq_decoding       (seq_state == 3'd5),
    .job_abort          (qm_abort_mask[eng_queue]),
    .res_llr_addr       (res_llr_addr),
    .llr_enable         ({
      u_result.g_llr[7].g_parity[1].g_copy[1].u_llr.enable,
      u_result.g_llr[7].g_parity[0].g_copy[1].u_llr.enable,
      u_result.g_llr[6].g_parity[1].g_copy[1].u_llr.enable,
      u_result.g_llr[6].g_parity[0].g_copy[1].u_llr.enable,
      u_result.g_llr[5].g_parity[1].g_copy[1].u_llr.enable,
      u_result.g_llr[5].g_parity[0].g_copy[1].u_llr.enable,
      u_result.g_llr[4].g_parity[1].g_copy[1].u_llr.enable,
      u_result.g_llr[4].g_parity[0].g_copy[1].u_llr.enable,
      u_result.g_llr[3].g_parity[1].g_copy[1].u_llr.enable,
      u_result.g_llr[3].g_parity[0].g_copy[1].u_llr.enable,
      u_result.g_llr[2].g_parity[1].g_copy[1].u_llr.enable,
      u_result.g_llr[2].g_parity[0].g_copy[1].u_llr.enable,
      u_result.g_llr[1].g_parity[1].g_copy[1].u_llr.enable,
      u_result.g_llr[1].g_parity[0].g_copy[1].u_llr.enable,
      u_result.g_llr[0].g_parity[1].g_copy[1].u_llr.enable,
      u_result.g_llr[0].g_parity[0].g_copy[1].u_llr.enable,
      u_result.g_llr[7].g_parity[1].g_copy[0].u_llr.enable,
      u_result.g_llr[7].g_parity[0].g_copy[0].u_llr.enable,
      u_result.g_llr[6].g_parity[1].g_copy[0].u_llr.enable,
      u_result.g_llr[6].g_parity[0].g_copy[0].u_llr.enable,
      u_result.g_llr[5].g_parity[1].g_copy[0].u_llr.enable,
      u_result.g_llr[5].g_parity[0].g_copy[0].u_llr.enable,
      u_result.g_llr[4].g_parity[1].g_copy[0].u_llr.enable,
      u_result.g_llr[4].g_parity[0].g_copy[0].u_llr.enable,
      u_result.g_llr[3].g_parity[1].g_copy[0].u_llr.enable,
      u_result.g_llr[3].g_parity[0].g_copy[0].u_llr.enable,
      u_result.g_llr[2].g_parity[1].g_copy[0].u_llr.enable,
      u_result.g_llr[2].g_parity[0].g_copy[0].u_llr.enable,
      u_result.g_llr[1].g_parity[1].g_copy[0].u_llr.enable,
      u_result.g_llr[1].g_parity[0].g_copy[0].u_llr.enable,
      u_result.g_llr[0].g_parity[1].g_copy[0].u_llr.enable,
      u_result.g_llr[0].g_parity[0].g_copy[0].u_llr.enable
    }),
    .llr_write_enable   ({
      u_result.g_llr[7].g_parity[1].g_copy[1].u_llr.write_enable,
      u_result.g_llr[7].g_parity[0].g_copy[1].u_llr.write_enable,
      u_result.g_llr[6].g_parity[1].g_copy[1].u_llr.write_enable,
      u_result.g_llr[6].g_parity[0].g_copy[1].u_llr.write_enable,
      u_result.g_llr[5].g_parity[1].g_copy[1].u_llr.write_enable,
      u_result.g_llr[5].g_parity[0].g_copy[1].u_llr.write_enable,
      u_result.g_llr[4].g_parity[1].g_copy[1].u_llr.write_enable,
      u_result.g_llr[4].g_parity[0].g_copy[1].u_llr.write_enable,
      u_result.g_llr[3].g_parity[1].g_copy[1].u_llr.write_enable,
      u_result.g_llr[3].g_parity[0].g_copy[1].u_llr.write_enable,
      u_result.g_llr[2].g_parity[1].g_copy[1].u_llr.write_enable,
      u_result.g_llr[2].g_parity[0].g_copy[1].u_llr.write_enable,
      u_result.g_llr[1].g_parity[1].g_copy[1].u_llr.write_enable,
      u_result.g_llr[1].g_parity[0].g_copy[1].u_llr.write_enable,
      u_result.g_llr[0].g_parity[1].g_copy[1].u_llr.write_enable,
      u_result.g_llr[0].g_parity[0].g_copy[1].u_llr.write_enable,
      u_result.g_llr[7].g_parity[1].g_copy[0].u_llr.write_enable,
      u_result.g_llr[7].g_parity[0].g_copy[0].u_llr.write_enable,
      u_result.g_llr[6].g_parity[1].g_copy[0].u_llr.write_enable,
      u_result.g_llr[6].g_parity[0].g_copy[0].u_llr.write_enable,
      u_result.g_llr[5].g_parity[1].g_copy[0].u_llr.write_enable,
      u_result.g_llr[5].g_parity[0].g_copy[0].u_llr.write_enable,
      u_result.g_llr[4].g_parity[1].g_copy[0].u_llr.write_enable,
      u_result.g_llr[4].g_parity[0].g_copy[0].u_llr.write_enable,
      u_result.g_llr[3].g_parity[1].g_copy[0].u_llr.write_enable,
      u_result.g_llr[3].g_parity[0].g_copy[0].u_llr.write_enable,
      u_result.g_llr[2].g_parity[1].g_copy[0].u_llr.write_enable,
      u_result.g_llr[2].g_parity[0].g_copy[0].u_llr.write_enable,
      u_result.g_llr[1].g_parity[1].g_copy[0].u_llr.write_enable,
      u_result.g_llr[1].g_parity[0].g_copy[0].u_llr.write_enable,
      u_result.g_llr[0].g_parity[1].g_copy[0].u_llr.write_enable,
      u_result.g_llr[0].g_parity[0].g_copy[0].u_llr.write_enable
    })
);
