// Lockstep of the MAP units, slot use and the result-buffer release handshake
module tf_eng_chk (
    input        clk,
    input        rst_n,
    input        stall,
    input [ 7:0] map_read_valid,
    input [ 7:0] map_read_segment,
    input [87:0] map_read_step,
    input [ 7:0] map_out_valid,
    input [ 7:0] map_done,
    input [ 7:0] map_busy,
    input        itc_half_start,
    input [ 1:0] eng_slot_busy,
    input [ 1:0] eng_slot_started,
    input        load_valid,
    input        load_slot,
    input        seq_running,
    input        seq_slot,
    input [ 7:0] ilv_result_valid,
    input        result_copy,
    input        eng_held,
    input        eng_hold,
    input        eng_hold_copy,
    input        res_valid,
    input        res_ready,
    input [ 3:0] res_status,
    input [ 4:0] res_half_iterations,
    input [31:0] res_cycles,
    input        res_release
);

  // lockstep
  genvar unit;
  generate
    for (unit = 1; unit < 8; unit = unit + 1) begin : g_unit
      a_read_lockstep :
      assert property (@(posedge clk) disable iff (!rst_n)
          map_read_valid[unit] == map_read_valid[0] &&
          (!map_read_valid[0] || (map_read_segment[unit] == map_read_segment[0] &&
                                  map_read_step[11*unit+:11] == map_read_step[10:0])))
      else $error("tf_eng: MAP unit %0d read request differs from unit 0", unit);

      a_out_lockstep :
      assert property (@(posedge clk) disable iff (!rst_n)
          map_out_valid[unit] == map_out_valid[0] && map_done[unit] == map_done[0] &&
          map_busy[unit] == map_busy[0])
      else $error("tf_eng: MAP unit %0d output, done or busy differs from unit 0", unit);
    end
  endgenerate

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
    .map_read_segment   (map_read_segment),
    .map_read_step      (map_read_step),
    .map_out_valid      (map_out_valid),
    .map_done           (map_done),
    .map_busy           (map_busy),
    .itc_half_start     (itc_half_start),
    .eng_slot_busy      (eng_slot_busy),
    .eng_slot_started   (eng_slot_started),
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
    .res_status         (res_status),
    .res_half_iterations(res_half_iterations),
    .res_cycles         (res_cycles),
    .res_release        (res_release)
);
