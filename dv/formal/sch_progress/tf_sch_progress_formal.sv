// Unbounded progress and deficit bounds of tf_sch at two queues and one engine
module tf_sch_progress_formal (
    input       clk,
    input [1:0] head_arrive,
    input [1:0] head_iter,
    input [1:0] latency_in,
    input [3:0] cap_in,
    input [1:0] slot_release,
    input       cmd_ready,
    input [1:0] return_free,
    input       end_offer,
    input       end_queue,
    input [3:0] end_entry,
    input [7:0] end_used_in,
    input       end_ready
);

  `include "tf_defs.vh"

  localparam QUEUES = 2;
  localparam JW = TF_JOB_WIDTH;

  // Reduced settings. K = 0 is a short sub-block of even M, so a job is
  // charged H C, 8 at one iteration and 16 at two. One quantum of the lighter queue is above the
  // lowest deficit, so every refill uses s = 0, and the clamp of 1 keeps
  // every correction below the smallest charge.
  localparam [7:0] WEIGHT0 = 8'd1;
  localparam [7:0] WEIGHT1 = 8'd2;
  localparam [15:0] QUANTUM = 16'd32;
  localparam [7:0] COST = 8'd4;
  localparam [15:0] CLAMP = 16'd1;
  localparam [3:0] QUEUE_ITER = 4'd2;

  // bounds of the reduced harness
  localparam OVERTAKE_BOUND = 11;
  localparam PROGRESS_CYCLES = 16;
  localparam integer DEFICIT_LOW = -20;
  localparam integer DEFICIT_HIGH = 85;
  localparam integer DEFICIT_FLOOR = -(524287 + 16 * 65535);

  integer queue;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // latency class and in-flight caps (0 to 3), fixed from the first cycle
  reg [1:0] latency_r;
  reg [7:0] cap_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      latency_r <= latency_in;
      cap_r <= {2'd0, cap_in[3:2], 2'd0, cap_in[1:0]};
    end
  end

  // queue heads: a fetched job stays until popped, a returned job goes first
  reg  [     1:0] head_valid;
  reg  [     1:0] head_single;
  reg  [     1:0] return_valid;
  reg  [     1:0] return_single;
  reg  [     4:0] outstanding     [0:1];

  wire [     1:0] pop;
  wire [     1:0] visible = head_valid | return_valid;
  wire [     1:0] head_iter_now = (return_valid & return_single) | (~return_valid & head_single);
  reg  [2*JW-1:0] head_job;

  always @(*) begin
    head_job = {2 * JW{1'b0}};
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      head_job[JW*queue+4] = queue[0];
      head_job[JW*queue+TF_JOB_DESC_LSB+TF_D0_ITER_LSB] = head_iter_now[queue];
      head_job[JW*queue+TF_JOB_SET_LSB+TF_SET_ITER_LSB+:4] = QUEUE_ITER;
      // natural-order input, which has no load-path charge
      head_job[JW*queue+TF_JOB_DESC_LSB+TF_D0_FORMAT_LSB+:2] = TF_FORMAT_NATURAL;
    end
  end

  // Engine 0 with two slots. No slot reports a started job, so nothing is
  // preempted and no job goes back to its queue.
  reg  [     1:0] slot_busy;
  wire [     1:0] slot_started = 2'b00;
  wire [     0:0] job_valid;
  wire            job_slot;
  wire [  JW-1:0] job_word;
  wire [     0:0] cancel_valid;
  wire            cancel_slot;
  wire [     0:0] cancel_ready = slot_busy[cancel_slot] && !slot_started[cancel_slot];

  wire            cmd_valid;
  wire [  JW-1:0] cmd_job;
  wire [     1:0] cmd_engine;
  wire            cmd_slot;
  wire            cmd_cancel;
  wire            return_valid_out;
  wire [  JW-1:0] return_job;
  wire            return_queue = return_job[4];
  wire            return_ready = return_free[return_queue] && !return_valid[return_queue];
  wire            return_take = return_valid_out && return_ready;

  // end reports only for queues with jobs outstanding
  wire            end_valid = end_offer && rst_n && outstanding[end_queue] != 5'd0;
  wire            end_take = end_valid && end_ready;

  wire            invalidate_valid;
  wire [     2:0] invalidate_queue;
  wire [    39:0] invalidate_address;
  wire [    13:0] invalidate_k;
  wire            enc_job_valid;
  wire [  JW-1:0] enc_job_word;
  wire            dmp_job_valid;
  wire [  JW-1:0] dmp_job_word;

  tf_sch #(
      .QUEUES   (QUEUES),
      .ENGINES  (1),
      .JOB_WIDTH(JW)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .qm_head_valid         (visible),
      .qm_head_job           (head_job),
      .sch_head_pop          (pop),
      .qm_weight             ({WEIGHT1, WEIGHT0}),
      .qm_inflight_cap       (cap_r),
      .qm_latency_class      (latency_r),
      .qm_drr_quantum        (QUANTUM),
      .qm_half_iteration_cost(COST),
      .qm_correction_clamp   (CLAMP),
      .eng_slot_busy         (slot_busy),
      .eng_slot_started      (slot_started),
      .sch_job_valid         (job_valid),
      .sch_job_slot          (job_slot),
      .sch_job_word          (job_word),
      .sch_cancel_valid      (cancel_valid),
      .sch_cancel_slot       (cancel_slot),
      .eng_cancel_ready      (cancel_ready),
      .cmd_valid             (cmd_valid),
      .cmd_ready             (cmd_ready),
      .cmd_job               (cmd_job),
      .cmd_engine            (cmd_engine),
      .cmd_slot              (cmd_slot),
      .cmd_cancel            (cmd_cancel),
      .sch_enc_job_valid     (enc_job_valid),
      .enc_job_ready         (1'b0),
      .sch_enc_job_word      (enc_job_word),
      .enc_unit_busy         (1'b1),
      .sch_dmp_job_valid     (dmp_job_valid),
      .dmp_job_ready         (1'b0),
      .sch_dmp_job_word      (dmp_job_word),
      .dmp_unit_busy         (1'b1),
      .sch_return_valid      (return_valid_out),
      .sch_return_ready      (return_ready),
      .sch_return_job        (return_job),
      .end_valid             (end_valid),
      .end_ready             (end_ready),
      .end_handle            ({2'd0, end_queue, end_entry}),
      .end_used_cycles       ({24'd0, end_used_in}),
      .sch_invalidate_valid  (invalidate_valid),
      .sch_invalidate_queue  (invalidate_queue),
      .sch_invalidate_address(invalidate_address),
      .sch_invalidate_k      (invalidate_k)
  );

  // Environment. Decode jobs with K = 0 and one or two iterations arrive at
  // will, and slots free at will.
  integer slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 2'b00;
      return_valid <= 2'b00;
      slot_busy <= 2'b00;
      for (queue = 0; queue < QUEUES; queue = queue + 1) begin
        outstanding[queue] <= 5'd0;
      end
    end else begin
      for (queue = 0; queue < QUEUES; queue = queue + 1) begin
        if (pop[queue]) begin
          if (return_valid[queue]) return_valid[queue] <= 1'b0;
          else head_valid[queue] <= 1'b0;
        end else if (!head_valid[queue] && head_arrive[queue]) begin
          head_valid[queue] <= 1'b1;
          head_single[queue] <= head_iter[queue];
        end
        if (return_take && return_queue == queue[0]) begin
          return_valid[queue] <= 1'b1;
          return_single[queue] <= return_job[TF_JOB_DESC_LSB+TF_D0_ITER_LSB];
        end
        outstanding[queue] <= outstanding[queue] + {4'd0, pop[queue]} -
            {4'd0, return_take && return_queue == queue[0]} -
            {4'd0, end_take && end_queue == queue[0]};
      end

      if (job_valid[0]) begin
        slot_busy[job_slot] <= 1'b1;
      end
      if (cancel_valid[0] && cancel_ready[0]) begin
        slot_busy[cancel_slot] <= 1'b0;
      end
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if (slot_busy[slot] && !(job_valid[0] && job_slot == slot[0]) &&
            !(cancel_valid[0] && cancel_ready[0] && cancel_slot == slot[0])) begin
          if (slot_release[slot]) begin
            slot_busy[slot] <= 1'b0;
          end
        end
      end
    end
  end

  // Waiting queues: a head in the scheduler's view and fewer jobs in flight
  // than the cap
  wire [4:0] inflight0 = dut.sch_inflight_flat[4:0];
  wire [4:0] inflight1 = dut.sch_inflight_flat[9:5];
  wire [4:0] cap0 = (cap_r[3:0] == 4'd0) ? 5'd1 : {1'b0, cap_r[3:0]};
  wire [4:0] cap1 = (cap_r[7:4] == 4'd0) ? 5'd1 : {1'b0, cap_r[7:4]};
  wire [1:0] waiting = dut.sch_head_valid_v & dut.sch_under_cap;

  // Overtakes: pops of the other queue while a queue waits, up to its own
  // pop. A latency-class pop does not count against a round-robin queue.
  reg  [5:0] overtake0;
  reg  [5:0] overtake1;

  always @(posedge clk) begin
    if (!rst_n) begin
      overtake0 <= 6'd0;
      overtake1 <= 6'd0;
    end else begin
      if (pop[0]) begin
        overtake0 <= 6'd0;
      end else if (waiting[0] && pop[1] && (latency_r[0] || !latency_r[1])) begin
        overtake0 <= overtake0 + 6'd1;
      end
      if (pop[1]) begin
        overtake1 <= 6'd0;
      end else if (waiting[1] && pop[0] && (latency_r[1] || !latency_r[0])) begin
        overtake1 <= overtake1 + 6'd1;
      end
    end
  end

  // Cycles without a pop while a queue waits for a free slot. Cycles in
  // which tf_rr holds a command back are not counted, and the jobs popped
  // but not yet in a slot are counted against the free slots.
  reg  [1:0] on_the_way;
  wire [1:0] free_slots = {1'b0, !slot_busy[0]} + {1'b0, !slot_busy[1]};
  wire       slot_waiting = (|waiting) && (free_slots > on_the_way);
  reg  [4:0] progress_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      on_the_way <= 2'd0;
      progress_count <= 5'd0;
    end else begin
      on_the_way <= on_the_way + {1'b0, |pop} - {1'b0, job_valid[0]};
      if (|pop || !slot_waiting) begin
        progress_count <= 5'd0;
      end else if (!(cmd_valid && !cmd_ready)) begin
        progress_count <= progress_count + 5'd1;
      end
    end
  end

  wire signed [23:0] deficit0 = dut.sch_deficit_flat[23:0];
  wire signed [23:0] deficit1 = dut.sch_deficit_flat[47:24];

  // Turn: a candidate is decided before the others of its class have had
  // QUEUES decisions
  reg [3:0] turn_count[0:1];
  reg [1:0] turn_latency;

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_count[0] <= 4'd0;
      turn_count[1] <= 4'd0;
      turn_latency <= 2'b00;
    end else begin
      turn_latency <= latency_r;
      for (queue = 0; queue < QUEUES; queue = queue + 1) begin
        if (!(latency_r[queue] ? dut.sch_latency_candidates[queue] :
              dut.sch_drr_candidates[queue]) ||
            latency_r[queue] != turn_latency[queue] ||
            (dut.decide_dispatch && dut.decide_queue == queue[2:0])) begin
          turn_count[queue] <= 4'd0;
        end else if (dut.decide_dispatch && dut.decide_latency == latency_r[queue]) begin
          turn_count[queue] <= turn_count[queue] + 4'd1;
        end
      end
    end
  end

  // Invariants of the pipeline that make the rules inductive
  localparam K_FIELD = TF_JOB_DESC_LSB + 32 * TF_DW_K;
  localparam ITER_FIELD = TF_JOB_DESC_LSB + TF_D0_ITER_LSB;
  localparam SET_ITER_FIELD = TF_JOB_SET_LSB + TF_SET_ITER_LSB;
  localparam OP_FIELD = TF_JOB_DESC_LSB + TF_D0_OP_LSB;
  localparam FORMAT_FIELD = TF_JOB_DESC_LSB + TF_D0_FORMAT_LSB;

  wire        out_queue = dut.out_job[4];
  wire        s1_queue = dut.u_charge.charge_handle_s1[4];
  wire        s2_queue = dut.charge_handle[4];
  wire signed [23:0] out_deficit = out_queue ? deficit1 : deficit0;
  wire signed [23:0] s1_deficit = s1_queue ? deficit1 : deficit0;
  wire signed [23:0] s2_deficit = s2_queue ? deficit1 : deficit0;
  wire signed [23:0] dec_deficit = dut.dec_queue[0] ? deficit1 : deficit0;
  wire [1:0] out_hold = out_queue ? dut.u_deficit.sch_hold[1] : dut.u_deficit.sch_hold[0];
  wire [1:0] s1_hold = s1_queue ? dut.u_deficit.sch_hold[1] : dut.u_deficit.sch_hold[0];
  wire [1:0] s2_hold = s2_queue ? dut.u_deficit.sch_hold[1] : dut.u_deficit.sch_hold[0];
  wire [3:0] stage = dut.u_deficit.refill_stage;
  wire signed [23:0] refill_size[0:1];
  assign refill_size[0] = {8'd0, QUANTUM} * WEIGHT0;
  assign refill_size[1] = {8'd0, QUANTUM} * WEIGHT1;

  // Credit of each queue once its pending decision and charge have landed,
  // and the decisions that credit and corrections still allow, each of
  // which costs at least 8 - 1
  wire [1:0] pending = {dut.dec_valid && dut.dec_queue[0], dut.dec_valid && !dut.dec_queue[0]};
  wire [5:0] overtake[0:1];
  assign overtake[0] = overtake0;
  assign overtake[1] = overtake1;
  wire signed [23:0] deficit[0:1];
  assign deficit[0] = deficit0;
  assign deficit[1] = deficit1;
  reg signed [23:0] credit[0:1];
  reg signed [23:0] ahead[0:1];
  reg [5:0] budget[0:1];

  // Corrections still to come for each queue: its jobs outstanding or
  // decided, and the end reports in the end pipeline, each of at most 1
  reg [2:0] corrections[0:1];
  wire [4:0] cap_of[0:1];
  assign cap_of[0] = cap0;
  assign cap_of[1] = cap1;

  wire signed [23:0] floor_gap[0:1];
  assign floor_gap[0] = 24'sd1 - $signed({19'd0, cap0 + 5'd2 - {2'd0, corrections[0]}});
  assign floor_gap[1] = 24'sd1 - $signed({19'd0, cap1 + 5'd2 - {2'd0, corrections[1]}});

  always @(*) begin
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      corrections[queue] = outstanding[queue][2:0] + {2'd0, pending[queue]} +
          {2'd0, dut.u_deficit.end_valid_s1 && dut.u_deficit.end_queue_s1[0] == queue[0]} +
          {2'd0, dut.u_deficit.end_valid_s2 && dut.u_deficit.end_queue_s2[0] == queue[0]} +
          {2'd0, dut.u_deficit.end_valid_s3 && dut.u_deficit.end_queue_s3[0] == queue[0]};
    end
  end

  always @(*) begin
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      credit[queue] = deficit[queue];
      if (dut.fire_take_d && dut.out_charged && out_queue == queue[0]) begin
        credit[queue] = credit[queue] - (dut.out_job[ITER_FIELD] ? 24'sd8 : 24'sd16);
      end
      if (dut.u_charge.charge_valid_s1 && dut.u_charge.charge_charged_s1 &&
          s1_queue == queue[0]) begin
        credit[queue] = credit[queue] - {16'd0, dut.u_charge.charge_halves_s1, 2'd0};
      end
      if (dut.charge_valid && dut.charge_charged && s2_queue == queue[0]) begin
        credit[queue] = credit[queue] - {5'd0, dut.charge_amount};
      end
      if (pending[queue] && !dut.dec_latency) begin
        credit[queue] = credit[queue] - (head_iter_now[queue] ? 24'sd8 : 24'sd16);
      end
      ahead[queue] = credit[queue] + {21'd0, corrections[queue]};
      budget[queue] = (ahead[queue] > 0) ? 6'((ahead[queue] + 24'sd6) / 24'sd7) : 6'd0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (turn_count[0] < QUEUES);
      assert (turn_count[1] < QUEUES);
      assert (overtake0 < OVERTAKE_BOUND);
      assert (overtake1 < OVERTAKE_BOUND);
      assert (progress_count < PROGRESS_CYCLES);
      // The harness corrects latency-class jobs too, which tf_sch never
      // does because they are not charged, so only round-robin deficits
      // are bounded here.
      if (!latency_r[0]) assert (deficit0 >= DEFICIT_LOW && deficit0 <= DEFICIT_HIGH);
      if (!latency_r[1]) assert (deficit1 >= DEFICIT_LOW && deficit1 <= DEFICIT_HIGH);
      if (!latency_r[0]) assert (deficit0 >= DEFICIT_FLOOR);
      if (!latency_r[1]) assert (deficit1 >= DEFICIT_FLOOR);

      // no preemption without a started slot
      assert (!dut.pre_valid && !dut.ret_valid && !return_valid[0] && !return_valid[1]);
      assert (!dut.dec_valid || (!dut.dec_preempt && dut.dec_queue[2:1] == 2'd0 &&
              dut.dec_latency == latency_r[dut.dec_queue[0]]));
      assert (dut.sch_drr_last[2:1] == 2'd0 && dut.sch_latency_last[2:1] == 2'd0);
      assert (stage == 4'd0 || stage == 4'd1 || stage == 4'd2 || stage == 4'd4 || stage == 4'd8);
      assert ($signed(dut.u_deficit.end_correction_s3) >= -18'sd1 &&
              $signed(dut.u_deficit.end_correction_s3) <= 18'sd1);

      // the job in the output register
      if (dut.out_valid || dut.fire_take_d) begin
        assert (dut.out_job[K_FIELD+3+:11] == 11'd0 && dut.out_job[OP_FIELD+:2] == TF_OP_DECODE);
        assert (dut.out_job[ITER_FIELD+1+:3] == 3'd0 && dut.out_job[SET_ITER_FIELD+:4] == QUEUE_ITER);
        assert (dut.out_job[6:5] == 2'd0 && dut.out_charged == !latency_r[out_queue]);
        assert (!dut.out_cancel && dut.out_resource[3:1] == 3'd0);
        assert (dut.out_job[FORMAT_FIELD+:2] == TF_FORMAT_NATURAL);
      end
      if (dut.u_charge.charge_valid_s1) begin
        assert (dut.u_charge.charge_op_s1 == TF_OP_DECODE && dut.u_charge.charge_sum_s1 == 11'd4);
        assert (dut.u_charge.charge_halves_s1 == 6'd2 || dut.u_charge.charge_halves_s1 == 6'd4);
        assert (dut.u_charge.charge_handle_s1[6:5] == 2'd0);
        assert (dut.u_charge.charge_charged_s1 == !latency_r[s1_queue]);
        assert (dut.u_charge.charge_load_s1 == 19'd0);
      end
      if (dut.charge_valid) begin
        assert (dut.charge_amount == 19'd8 || dut.charge_amount == 19'd16);
        assert (dut.charge_handle[6:5] == 2'd0 && dut.charge_charged == !latency_r[s2_queue]);
      end

      // a charged job keeps its queue held and its deficit positive until
      // the charge lands
      if (dut.dec_valid && !dut.dec_latency) assert (dec_deficit >= floor_gap[dut.dec_queue[0]]);
      if (dut.fire_take_d) begin
        assert (out_hold == 2'd3 && (!dut.out_charged || out_deficit >= floor_gap[out_queue]));
      end
      if (dut.u_charge.charge_valid_s1) begin
        assert (s1_hold == 2'd2 &&
                (!dut.u_charge.charge_charged_s1 || s1_deficit >= floor_gap[s1_queue]));
      end
      if (dut.charge_valid) begin
        assert (s2_hold == 2'd1 && (!dut.charge_charged || s2_deficit >= floor_gap[s2_queue]));
      end

      // corrections: the lowest deficit falls by one for each correction
      // that has come, and credit and corrections to come stay below one
      // refill
      assert (dut.u_deficit.end_queue_s2[2:1] == 2'd0 && dut.u_deficit.end_queue_s3[2:1] == 2'd0);
      for (queue = 0; queue < QUEUES; queue = queue + 1) begin
        assert ({2'd0, corrections[queue]} <= cap_of[queue] + 5'd2);
        if (!latency_r[queue]) begin
          assert (deficit[queue] >= floor_gap[queue] - 24'sd16);
          assert (ahead[queue] <= refill_size[queue] + $signed({19'd0, cap_of[queue]}) + 24'sd2);
          if (pending[queue]) begin
            assert (ahead[queue] <= refill_size[queue] + $signed({19'd0, cap_of[queue]}) - 24'sd5);
          end
          if (stage != 4'd0 && dut.u_deficit.refill_mask[queue]) begin
            assert (ahead[queue] <= $signed({19'd0, cap_of[queue]}) + 24'sd2);
          end
        end
      end
      assert (!(dut.fire_take_d && dut.u_charge.charge_valid_s1));
      assert (!(dut.u_charge.charge_valid_s1 && dut.charge_valid));
      if (dut.refill_busy && dut.dec_valid) assert (dut.dec_latency);

      // Counted cycles without a pop, by how far the scheduler is from its
      // next decision: holds, then a refill of four stages, then the
      // decision and the fire
      if (slot_waiting) begin
        if (dut.dec_valid) begin
          assert (progress_count <= (dut.out_valid ? 5'd14 : 5'd15));
        end else if (stage != 4'd0) begin
          assert (progress_count <= (stage[0] ? 5'd8 : stage[1] ? 5'd9 : stage[2] ? 5'd10 : 5'd11));
        end else if (|dut.sch_latency_candidates[1:0] || |dut.sch_drr_candidates[1:0]) begin
          assert (progress_count <= 5'd12);
        end else begin
          assert (progress_count <= 5'd6);
        end
      end

      // a decided queue has its head, and jobs in flight are the jobs
      // outstanding at the ports plus the decision and the end report on
      // their way
      if (dut.dec_valid) assert (visible[dut.dec_queue[0]]);
      if (dut.dec_valid) begin
        assert (dut.dec_latency ? dut.sch_latency_last == dut.dec_queue :
                dut.sch_drr_last == dut.dec_queue);
      end
      assert (dut.u_deficit.end_queue_s1[2:1] == 2'd0);
      for (queue = 0; queue < QUEUES; queue = queue + 1) begin
        assert (dut.sch_inflight_flat[5*queue+:5] == outstanding[queue] + {4'd0, pending[queue]} +
                {4'd0, dut.u_deficit.end_valid_s1 && dut.u_deficit.end_queue_s1[0] == queue[0]});
      end
      assert (inflight0 <= cap0 && inflight1 <= cap1);
      assert (outstanding[0] <= cap0 && outstanding[1] <= cap1);

      // slot claims: the pending decision's slot and the slot of the job in
      // the output register, both free, or a slot the engine reports busy
      assert (on_the_way == {1'b0, dut.out_valid});
      if (dut.dec_valid) begin
        assert (dut.dec_resource[3:1] == 3'd0 && dut.u_slots.sch_claim[dut.dec_resource[0]] &&
                !slot_busy[dut.dec_resource[0]]);
      end
      if (dut.out_valid) begin
        assert (dut.u_slots.sch_claim[dut.out_resource[0]] && !slot_busy[dut.out_resource[0]]);
        if (dut.dec_valid) assert (dut.dec_resource[0] != dut.out_resource[0]);
      end
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if (dut.u_slots.sch_claim[slot]) begin
          assert (slot_busy[slot] || (dut.dec_valid && dut.dec_resource[0] == slot[0]) ||
                  (dut.out_valid && dut.out_resource[0] == slot[0]));
        end
      end

      // Overtakes. A queue that waits keeps waiting until its own decision.
      // While a round-robin queue may still lose its credit, its overtakes
      // and the decisions that the other queue's credit and corrections
      // still allow stay within ten. A queue whose credit outlasts its
      // corrections is next after the other queue, and a latency-class
      // queue is overtaken at most once.
      for (queue = 0; queue < QUEUES; queue = queue + 1) begin
        if (!waiting[queue] && !pending[queue]) assert (overtake[queue] == 6'd0);
        if (pending[queue]) assert (overtake[queue] <= (latency_r[queue] ? 6'd1 : 6'd10));
        if (!latency_r[queue] && latency_r[!queue]) assert (overtake[queue] == 6'd0);
        if (waiting[queue] && !pending[queue] && !latency_r[queue] && !latency_r[!queue]) begin
          if (deficit[queue] - $signed({21'd0, corrections[queue]}) <= 0) begin
            assert (overtake[queue] + {5'd0, pending[!queue]} + budget[!queue] <= 6'd10);
          end
          else assert (overtake[queue] + {5'd0, pending[!queue]} <= 6'd10);
          if (!pending[queue] && (overtake[queue] != 6'd0 || pending[!queue])) begin
            assert (dut.sch_drr_last[0] == !queue[0]);
          end
        end
        if (waiting[queue] && latency_r[queue]) begin
          assert (overtake[queue] + {5'd0, pending[!queue]} <= 6'd1);
          if (latency_r[!queue] && !pending[queue] &&
              (overtake[queue] != 6'd0 || pending[!queue])) begin
            assert (dut.sch_latency_last[0] == !queue[0]);
          end
        end
      end
    end
  end

endmodule
