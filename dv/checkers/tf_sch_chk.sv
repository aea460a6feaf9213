// Handshake, bookkeeping and progress rules for tf_sch
module tf_sch_chk #(
    parameter QUEUES = 8,
    parameter ENGINES = 4,
    parameter JOB_WIDTH = 744,
    parameter PROGRESS_CYCLES = 16
) (
    input clk,
    input rst_n,

    input [QUEUES-1:0] qm_head_valid,
    input [QUEUES*JOB_WIDTH-1:0] qm_head_job,
    input [QUEUES-1:0] sch_head_pop,
    input [2*ENGINES-1:0] eng_slot_busy,
    input [ENGINES-1:0] sch_job_valid,
    input sch_job_slot,
    input [JOB_WIDTH-1:0] sch_job_word,
    input [ENGINES-1:0] sch_cancel_valid,
    input sch_cancel_slot,
    input [ENGINES-1:0] eng_cancel_ready,
    input cmd_valid,
    input cmd_ready,
    input [JOB_WIDTH-1:0] cmd_job,
    input [1:0] cmd_engine,
    input cmd_slot,
    input cmd_cancel,
    input sch_return_valid,
    input sch_return_ready,
    input [JOB_WIDTH-1:0] sch_return_job,
    input sch_enc_job_valid,
    input enc_job_ready,
    input [JOB_WIDTH-1:0] sch_enc_job_word,
    input enc_unit_busy,
    input sch_dmp_job_valid,
    input dmp_job_ready,
    input [JOB_WIDTH-1:0] sch_dmp_job_word,
    input dmp_unit_busy,

    input [QUEUES*24-1:0] deficits,
    input [QUEUES*5-1:0] inflight,
    input [QUEUES-1:0] eligible_view,
    input [QUEUES-1:0] latency_view,
    input [QUEUES*24-1:0] quantum_view,
    input [QUEUES-1:0] drr_candidates,
    input [QUEUES-1:0] latency_candidates,
    input decide_valid,
    input decide_latency,
    input [2:0] decide_queue
);

  // The lowest deficit that the charges, the clamp and the in-flight limit
  // allow is one largest charge (a QPSK demap job of E = 2^20 - 2, 524,287
  // symbols) plus a full negative correction for each of the 16 job-table
  // entries.
  localparam integer DEFICIT_FLOOR = -(524287 + 16 * 65535);
  localparam integer DEFICIT_SATURATED = -(1 << 23);

  // One refill reaches a positive deficit from the floor when weight x quantum
  // is at least this, so the progress bound applies.
  localparam integer QUANTUM_FOR_ONE_REFILL = 48;

  // Load command held with a stable payload
  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(cmd_job) && $stable(cmd_engine) &&
      $stable(cmd_slot) && $stable(cmd_cancel))
  else $error("tf_sch load command dropped or changed before cmd_ready");

  // job to the engine as tf_rr takes the command
  a_job_with_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|sch_job_valid) == (cmd_valid && cmd_ready && !cmd_cancel))
  else $error("tf_sch engine dispatch without its load command");

  a_job_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sch_job_valid))
  else $error("tf_sch dispatch to two engines");

  a_job_matches_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      |sch_job_valid |-> sch_job_valid[cmd_engine] && sch_job_slot == cmd_slot &&
      sch_job_word == cmd_job)
  else $error("tf_sch engine dispatch differs from the load command");

  a_job_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      |sch_job_valid |-> !eng_slot_busy[2*cmd_engine+cmd_slot])
  else $error("tf_sch dispatch into a busy slot");

  // unit job ports
  a_enc_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_enc_job_valid && !enc_job_ready |=> sch_enc_job_valid && $stable(sch_enc_job_word))
  else $error("tf_sch encode job dropped or changed before enc_job_ready");

  a_dmp_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_dmp_job_valid && !dmp_job_ready |=> sch_dmp_job_valid && $stable(sch_dmp_job_word))
  else $error("tf_sch demap job dropped or changed before dmp_job_ready");

  a_enc_job_idle_unit :
  assert property (@(posedge clk) disable iff (!rst_n) sch_enc_job_valid |-> !enc_unit_busy)
  else $error("tf_sch encode job offered to a busy encoder");

  a_dmp_job_idle_unit :
  assert property (@(posedge clk) disable iff (!rst_n) sch_dmp_job_valid |-> !dmp_unit_busy)
  else $error("tf_sch demap job offered to a busy demap job unit");

  a_one_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({cmd_valid, sch_enc_job_valid, sch_dmp_job_valid}))
  else $error("tf_sch offers one job on two ports");

  a_cancel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sch_cancel_valid))
  else $error("tf_sch cancel to two engines");

  a_return_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_return_valid && !sch_return_ready |=> sch_return_valid && $stable(sch_return_job))
  else $error("tf_sch returned job dropped or changed before sch_return_ready");

  a_pop_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sch_head_pop))
  else $error("tf_sch popped two queues in one cycle");

  a_pop_valid_head :
  assert property (@(posedge clk) disable iff (!rst_n) (sch_head_pop & ~qm_head_valid) == 0)
  else $error("tf_sch popped an empty queue");

  // Ownership, with the same rules as dv/formal/sch. Every popped job reaches
  // its resource before the next pop and sits in one slot only, and a
  // cancelled job is the one that goes back to its queue. The handle is the
  // low 7 bits of the job word.
  localparam SLOTS = 2 * ENGINES;

  wire delivered = (|sch_job_valid) || (sch_enc_job_valid && enc_job_ready) ||
      (sch_dmp_job_valid && dmp_job_ready);
  wire [6:0] delivered_handle = (|sch_job_valid) ? sch_job_word[6:0] :
      sch_enc_job_valid ? sch_enc_job_word[6:0] : sch_dmp_job_word[6:0];
  wire cancel_take = |(sch_cancel_valid & eng_cancel_ready);
  wire return_take = sch_return_valid && sch_return_ready;

  logic [6:0] pop_handle;
  logic [$clog2(SLOTS)-1:0] cancel_index;
  logic handle_elsewhere;
  logic delivery_open;
  logic [6:0] delivery_handle;
  logic [6:0] slot_handle[SLOTS];
  logic return_open;
  logic [6:0] return_handle;

  always_comb begin
    pop_handle = 7'd0;
    for (int head = 0; head < QUEUES; head++) begin
      if (sch_head_pop[head]) pop_handle = qm_head_job[JOB_WIDTH*head+:7];
    end
    cancel_index = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (sch_cancel_valid[engine]) cancel_index = ($clog2(SLOTS))'(2 * engine + 32'(sch_cancel_slot));
    end
    handle_elsewhere = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (eng_slot_busy[slot] && slot != 2 * int'(cmd_engine) + int'(cmd_slot) &&
          slot_handle[slot] == sch_job_word[6:0]) begin
        handle_elsewhere = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivery_open <= 1'b0;
      return_open <= 1'b0;
    end else begin
      if (|sch_head_pop) begin
        delivery_open <= 1'b1;
        delivery_handle <= pop_handle;
      end else if (delivered) begin
        delivery_open <= 1'b0;
      end
      if (|sch_job_valid) slot_handle[2*cmd_engine+cmd_slot] <= sch_job_word[6:0];
      if (cancel_take) begin
        return_open <= 1'b1;
        return_handle <= slot_handle[cancel_index];
      end else if (return_take) begin
        return_open <= 1'b0;
      end
    end
  end

  a_pop_after_delivery :
  assert property (@(posedge clk) disable iff (!rst_n) |sch_head_pop |-> !delivery_open)
  else $error("tf_sch popped a job before the last popped job %0h reached its resource",
              delivery_handle);

  a_delivery_is_popped_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      delivered |-> delivery_open && delivered_handle == delivery_handle)
  else $error("tf_sch delivered job %0h, the popped job is %0h", delivered_handle,
              delivery_handle);

  a_job_in_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) |sch_job_valid |-> !handle_elsewhere)
  else $error("tf_sch dispatched job %0h that another slot holds", sch_job_word[6:0]);

  a_cancel_after_return :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_take |-> !return_open)
  else $error("tf_sch cancelled a slot before the last cancelled job went back");

  a_return_is_cancelled_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_take |-> return_open && sch_return_job[6:0] == return_handle)
  else $error("tf_sch returned job %0h, the cancelled job is %0h", sch_return_job[6:0],
              return_handle);

  a_cancel_command_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_cancel |-> cmd_job[6:0] == slot_handle[2*cmd_engine+cmd_slot])
  else $error("tf_sch cancel command for job %0h, the slot holds %0h", cmd_job[6:0],
              slot_handle[2*cmd_engine+cmd_slot]);

  // Deficit and in-flight bounds
  genvar queue;
  generate
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin : g_queue
      a_deficit_floor :
      assert property (@(posedge clk) disable iff (!rst_n)
          $signed(deficits[24*queue+:24]) >= DEFICIT_FLOOR)
      else $error("tf_sch deficit of queue %0d below its bound: %0d", queue,
                  $signed(deficits[24*queue+:24]));

      a_deficit_not_saturated :
      assert property (@(posedge clk) disable iff (!rst_n)
          $signed(deficits[24*queue+:24]) != DEFICIT_SATURATED)
      else $error("tf_sch deficit of queue %0d saturated low", queue);

      a_inflight_bound :
      assert property (@(posedge clk) disable iff (!rst_n) inflight[5*queue+:5] <= 5'd16)
      else $error("tf_sch in-flight count of queue %0d out of range", queue);
    end
  endgenerate

  // While a queue is eligible for a free resource, a pop must come within
  // PROGRESS_CYCLES cycles. Cycles in which tf_rr holds the command back are
  // not counted.
  wire [QUEUES-1:0] progress_queue;
  generate
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin : g_progress
      assign progress_queue[queue] = eligible_view[queue] &&
          (latency_view[queue] || quantum_view[24*queue+:24] >= QUANTUM_FOR_ONE_REFILL);
    end
  endgenerate

  wire progress_waiting = |progress_queue;
  wire progress_stalled = cmd_valid && !cmd_ready;
  reg [7:0] progress_count;

  // A queue reset can take a head away after a refill was sized for its queue
  // or a decision named it. That work is lost outside tf_sch, so the count
  // starts again when a head goes without a pop.
  reg [QUEUES-1:0] head_valid_last;
  reg [QUEUES-1:0] head_pop_last;
  wire head_withdrawn = |(head_valid_last & ~head_pop_last & ~qm_head_valid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_last <= '0;
      head_pop_last <= '0;
    end else begin
      head_valid_last <= qm_head_valid;
      head_pop_last <= sch_head_pop;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      progress_count <= 8'd0;
    end else if (|sch_head_pop || head_withdrawn || !progress_waiting) begin
      progress_count <= 8'd0;
    end else if (!progress_stalled && progress_count != 8'hff) begin
      progress_count <= progress_count + 8'd1;
    end
  end

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) progress_count < PROGRESS_CYCLES)
  else $error("tf_sch left a free resource idle for %0d cycles while a queue was eligible",
              progress_count);

  // a latency-class job takes a preloaded slot
  c_latency_preemption :
  cover property (@(posedge clk) disable iff (!rst_n) |(sch_cancel_valid & eng_cancel_ready));

  // A candidate queue is decided before the others of its class have had
  // QUEUES decisions. Latency decisions go ahead of round-robin ones and do
  // not count against a round-robin queue.
  logic [3:0] turn_count[QUEUES];
  logic [QUEUES-1:0] turn_latency;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int head = 0; head < QUEUES; head++) turn_count[head] <= 4'd0;
      turn_latency <= '0;
    end else begin
      turn_latency <= latency_view;
      for (int head = 0; head < QUEUES; head++) begin
        if (!(latency_view[head] ? latency_candidates[head] : drr_candidates[head]) ||
            latency_view[head] != turn_latency[head] ||
            (decide_valid && int'(decide_queue) == head)) begin
          turn_count[head] <= 4'd0;
        end else if (decide_valid && decide_latency == latency_view[head]) begin
          turn_count[head] <= turn_count[head] + 4'd1;
        end
      end
    end
  end

  generate
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin : g_turn
      a_turn :
      assert property (@(posedge clk) disable iff (!rst_n) turn_count[queue] < QUEUES)
      else $error("tf_sch passed over candidate queue %0d %0d times", queue, turn_count[queue]);
    end
  endgenerate

endmodule

bind tf_sch tf_sch_chk #(
    .QUEUES   (QUEUES),
    .ENGINES  (ENGINES),
    .JOB_WIDTH(JOB_WIDTH)
) u_tf_sch_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .qm_head_valid   (qm_head_valid),
    .qm_head_job     (qm_head_job),
    .sch_head_pop    (sch_head_pop),
    .eng_slot_busy   (eng_slot_busy),
    .sch_job_valid   (sch_job_valid),
    .sch_job_slot    (sch_job_slot),
    .sch_job_word    (sch_job_word),
    .sch_cancel_valid(sch_cancel_valid),
    .sch_cancel_slot (sch_cancel_slot),
    .eng_cancel_ready(eng_cancel_ready),
    .cmd_valid       (cmd_valid),
    .cmd_ready       (cmd_ready),
    .cmd_job         (cmd_job),
    .cmd_engine      (cmd_engine),
    .cmd_slot        (cmd_slot),
    .cmd_cancel      (cmd_cancel),
    .sch_return_valid(sch_return_valid),
    .sch_return_ready(sch_return_ready),
    .sch_return_job  (sch_return_job),
    .sch_enc_job_valid(sch_enc_job_valid),
    .enc_job_ready   (enc_job_ready),
    .sch_enc_job_word(sch_enc_job_word),
    .enc_unit_busy   (enc_unit_busy),
    .sch_dmp_job_valid(sch_dmp_job_valid),
    .dmp_job_ready   (dmp_job_ready),
    .sch_dmp_job_word(sch_dmp_job_word),
    .dmp_unit_busy   (dmp_unit_busy),
    .deficits        (sch_deficit_flat),
    .inflight        (sch_inflight_flat),
    .eligible_view   (sch_head_valid_v & sch_under_cap & sch_resource_free),
    .latency_view    (sch_latency_v),
    .quantum_view    (sch_quantum_v),
    .drr_candidates  (sch_drr_candidates[QUEUES-1:0]),
    .latency_candidates(sch_latency_candidates[QUEUES-1:0]),
    .decide_valid    (decide_dispatch),
    .decide_latency  (decide_latency),
    .decide_queue    (decide_queue)
);
