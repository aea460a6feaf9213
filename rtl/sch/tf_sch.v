// Scheduler. Decode jobs at the queue heads are matched with free engine
// slots, latency-class queues first and the others by deficit round robin.
// One decision is registered at a time and fired the next cycle into the
// output register, which offers the load command to tf_rr and hands the job
// to the engine in the cycle tf_rr takes it. A latency job that finds no
// free slot cancels the preloaded job of the engine whose running job has
// the fewest estimated cycles left, and that job goes back to its queue.
module tf_sch #(
    parameter QUEUES    = 8,
    parameter ENGINES   = 4,
    parameter JOB_WIDTH = 744
) (
    input clk,
    input rst_n,

    // queue heads
    input  [          QUEUES-1:0] qm_head_valid,
    input  [QUEUES*JOB_WIDTH-1:0] qm_head_job,
    output [          QUEUES-1:0] sch_head_pop,

    // privileged registers
    input [QUEUES*8-1:0] qm_weight,
    input [QUEUES*4-1:0] qm_inflight_cap,
    input [  QUEUES-1:0] qm_latency_class,
    input [        15:0] qm_drr_quantum,
    input [         7:0] qm_half_iteration_cost,
    input [        15:0] qm_correction_clamp,

    // engine slots, slot s of engine e at bit 2e + s
    input [2*ENGINES-1:0] eng_slot_busy,
    input [2*ENGINES-1:0] eng_slot_started,

    // dispatch
    output [  ENGINES-1:0] sch_job_valid,
    output                 sch_job_slot,
    output [JOB_WIDTH-1:0] sch_job_word,

    // preemption of a preloaded slot
    output [ENGINES-1:0] sch_cancel_valid,
    output               sch_cancel_slot,
    input  [ENGINES-1:0] eng_cancel_ready,

    // load command to tf_rr
    output                 cmd_valid,
    input                  cmd_ready,
    output [JOB_WIDTH-1:0] cmd_job,
    output [          1:0] cmd_engine,
    output                 cmd_slot,
    output                 cmd_cancel,

    // preempted job back to tf_qm
    output                 sch_return_valid,
    input                  sch_return_ready,
    output [JOB_WIDTH-1:0] sch_return_job,

    // end reports taken by tf_qm
    input        end_valid,
    input        end_ready,
    input [ 6:0] end_handle,
    input [31:0] end_cycles,

    // table tag invalidation
    output        sch_invalidate_valid,
    output [ 2:0] sch_invalidate_queue,
    output [39:0] sch_invalidate_address,
    output [13:0] sch_invalidate_k
);

  `include "tf_defs.vh"

  localparam SLOTS = 2 * ENGINES;
  localparam DEFICIT_WIDTH = 24;
  localparam CHARGE_WIDTH = 17;
  localparam CORRECTION_WIDTH = 18;
  localparam SUM_WIDTH = 27;
  localparam PRODUCT_WIDTH = 24;
  localparam REFILL_WIDTH = 25;
  localparam SHIFTS = 16;
  localparam REMAIN_WIDTH = CHARGE_WIDTH;
  localparam HOLD_CYCLES = 2'd3;

  // job word fields
  localparam HANDLE_LSB = TF_JOB_HANDLE_LSB;
  localparam QUEUE_LSB = TF_JOB_HANDLE_LSB + TF_JOB_ENTRY_WIDTH;
  localparam DESC0 = TF_JOB_DESC_LSB;
  localparam K_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_K;
  localparam TABLE_LO_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_TABLE_LO;
  localparam TABLE_HI_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_TABLE_HI;
  localparam QUEUE_ITER_LSB = TF_JOB_SET_LSB + TF_SET_ITER_LSB;

  localparam signed [SUM_WIDTH-1:0] SUM_MAX = (1 <<< (DEFICIT_WIDTH - 1)) - 1;
  localparam signed [SUM_WIDTH-1:0] SUM_MIN = -(1 <<< (DEFICIT_WIDTH - 1));

  integer head_queue;
  integer free_slot;
  integer free_engine;
  integer eligible_queue;
  integer preempt_slot;
  integer refill_queue;
  integer refill_shift_index;
  integer deficit_queue;
  integer state_queue;
  integer claim_slot;
  integer claim_engine;

  // Round robin pick of the first candidate after the last one served
  function [3:0] rr_pick;
    input [7:0] candidates;
    input [2:0] last;
    reg [3:0] step;
    reg [2:0] index;
    begin
      rr_pick = 4'd0;
      for (step = 4'd8; step >= 4'd1; step = step - 4'd1) begin
        index = last + step[2:0];
        if (candidates[index]) begin
          rr_pick = {1'b1, index};
        end
      end
    end
  endfunction

  // Registered view of the queues

  reg [              QUEUES-1:0] sch_head_valid_v;
  reg [              QUEUES-1:0] sch_head_decode_v;
  reg [              QUEUES-1:0] sch_latency_v;
  reg [            QUEUES*4-1:0] sch_cap_v;
  reg [QUEUES*PRODUCT_WIDTH-1:0] sch_quantum_v;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_head_valid_v <= {QUEUES{1'b0}};
      sch_head_decode_v <= {QUEUES{1'b0}};
      sch_latency_v <= {QUEUES{1'b0}};
      sch_cap_v <= {QUEUES * 4{1'b0}};
      sch_quantum_v <= {QUEUES * PRODUCT_WIDTH{1'b0}};
    end else begin
      sch_head_valid_v <= qm_head_valid;
      sch_latency_v <= qm_latency_class;
      for (head_queue = 0; head_queue < QUEUES; head_queue = head_queue + 1) begin
        sch_head_decode_v[head_queue] <=
            qm_head_job[JOB_WIDTH*head_queue+DESC0+TF_D0_OP_LSB+:TF_D0_OP_WIDTH] == TF_OP_DECODE;
        sch_cap_v[4*head_queue+:4] <= (qm_inflight_cap[4*head_queue+:4] == 4'd0) ?
            4'd1 : qm_inflight_cap[4*head_queue+:4];
        sch_quantum_v[PRODUCT_WIDTH*head_queue+:PRODUCT_WIDTH] <=
            qm_weight[8*head_queue+:8] * qm_drr_quantum;
      end
    end
  end

  // Per-queue state

  reg signed [       DEFICIT_WIDTH-1:0] sch_deficit       [0:QUEUES-1];
  reg        [                     4:0] sch_inflight      [0:QUEUES-1];
  reg        [                     1:0] sch_hold          [0:QUEUES-1];
  reg        [                     2:0] sch_drr_last;
  reg        [                     2:0] sch_latency_last;

  wire       [              QUEUES-1:0] sch_positive;
  wire       [              QUEUES-1:0] sch_under_cap;
  wire       [              QUEUES-1:0] sch_held;

  // flattened copies for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [QUEUES*DEFICIT_WIDTH-1:0] sch_deficit_flat;
  wire       [            QUEUES*5-1:0] sch_inflight_flat;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar queue;
  generate
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin : g_queue_flags
      assign sch_deficit_flat[DEFICIT_WIDTH*queue+:DEFICIT_WIDTH] = sch_deficit[queue];
      assign sch_inflight_flat[5*queue+:5] = sch_inflight[queue];
      assign sch_positive[queue] = (sch_deficit[queue] > 0);
      assign sch_under_cap[queue] = sch_inflight[queue] < {1'b0, sch_cap_v[4*queue+:4]};
      assign sch_held[queue] = (sch_hold[queue] != 2'd0);
    end
  endgenerate

  // Per-slot state

  reg  [               SLOTS-1:0] sch_claim;
  reg  [               SLOTS-1:0] sch_slot_latency;
  reg  [               SLOTS-1:0] sch_slot_charged;
  reg  [             SLOTS*3-1:0] sch_slot_queue;
  reg  [  SLOTS*CHARGE_WIDTH-1:0] sch_slot_charge;
  reg  [               SLOTS-1:0] sch_started_d;
  reg  [             ENGINES-1:0] sch_preempted;
  reg  [ENGINES*REMAIN_WIDTH-1:0] sch_remaining;

  wire [               SLOTS-1:0] sch_slot_free = ~eng_slot_busy & ~sch_claim;

  // Slot choice: an idle engine first, so that every engine starts, then the
  // lowest free slot

  reg                             pick_slot_valid;
  reg  [                     2:0] pick_slot_index;

  always @(*) begin
    pick_slot_valid = 1'b0;
    pick_slot_index = 3'd0;
    for (free_slot = SLOTS - 1; free_slot >= 0; free_slot = free_slot - 1) begin
      if (sch_slot_free[free_slot]) begin
        pick_slot_valid = 1'b1;
        pick_slot_index = free_slot[2:0];
      end
    end
    for (free_engine = ENGINES - 1; free_engine >= 0; free_engine = free_engine - 1) begin
      if (sch_slot_free[2*free_engine] && sch_slot_free[2*free_engine+1]) begin
        pick_slot_index = {free_engine[1:0], 1'b0};
      end
    end
  end

  // Decision and output registers

  reg                  dec_valid;
  reg                  dec_preempt;
  reg                  dec_read_done;
  reg                  dec_latency;
  reg  [          2:0] dec_queue;
  reg  [          2:0] dec_slot_index;

  reg                  out_valid;
  reg                  out_cancel;
  reg                  out_charged;
  reg  [          2:0] out_slot_index;
  reg  [JOB_WIDTH-1:0] out_job;

  reg                  ret_valid;
  reg  [          2:0] ret_queue;
  reg  [JOB_WIDTH-1:0] ret_job;

  wire                 refill_busy;

  // eligibility
  reg  [   QUEUES-1:0] sch_eligible;
  reg  [          7:0] sch_latency_candidates;
  reg  [          7:0] sch_drr_eligible;
  reg  [          7:0] sch_drr_candidates;

  always @(*) begin
    sch_latency_candidates = 8'd0;
    sch_drr_eligible = 8'd0;
    for (eligible_queue = 0; eligible_queue < QUEUES; eligible_queue = eligible_queue + 1) begin
      sch_eligible[eligible_queue] = sch_head_valid_v[eligible_queue] &&
          sch_head_decode_v[eligible_queue] && sch_under_cap[eligible_queue] &&
          !sch_held[eligible_queue] && !(dec_valid && dec_queue == eligible_queue[2:0]);
      sch_latency_candidates[eligible_queue] = sch_eligible[eligible_queue] && sch_latency_v[eligible_queue];
      sch_drr_eligible[eligible_queue] = sch_eligible[eligible_queue] &&
          !sch_latency_v[eligible_queue] && pick_slot_valid;
    end
    sch_drr_candidates = sch_drr_eligible & {{(8 - QUEUES) {1'b0}}, sch_positive};
  end

  // preemption candidate, registered every cycle
  reg                    pre_valid;
  reg [             2:0] pre_slot_index;
  reg                    pre_found;
  reg [             2:0] pre_found_index;
  reg [REMAIN_WIDTH-1:0] pre_found_remaining;
  reg [       SLOTS-1:0] pre_candidate;

  always @(*) begin
    pre_found = 1'b0;
    pre_found_index = 3'd0;
    pre_found_remaining = {REMAIN_WIDTH{1'b1}};
    for (preempt_slot = 0; preempt_slot < SLOTS; preempt_slot = preempt_slot + 1) begin
      pre_candidate[preempt_slot] = eng_slot_busy[preempt_slot] && !eng_slot_started[preempt_slot] &&
          eng_slot_started[preempt_slot^1] && !sch_claim[preempt_slot] &&
          !sch_slot_latency[preempt_slot] && !sch_preempted[preempt_slot/2];
      if (pre_candidate[preempt_slot] && (!pre_found ||
          sch_remaining[REMAIN_WIDTH*(preempt_slot/2)+:REMAIN_WIDTH] < pre_found_remaining)) begin
        pre_found = 1'b1;
        pre_found_index = preempt_slot[2:0];
        pre_found_remaining = sch_remaining[REMAIN_WIDTH*(preempt_slot/2)+:REMAIN_WIDTH];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_valid <= 1'b0;
      pre_slot_index <= 3'd0;
    end else begin
      pre_valid <= pre_found;
      pre_slot_index <= pre_found_index;
    end
  end

  // decisions
  wire [3:0] pick_latency = rr_pick(sch_latency_candidates, sch_latency_last);
  wire [3:0] pick_drr = rr_pick(sch_drr_candidates, sch_drr_last);

  wire decide_latency = !dec_valid && pick_latency[3] && pick_slot_valid;
  wire decide_preempt = !dec_valid && pick_latency[3] && !pick_slot_valid && pre_valid &&
      !ret_valid;
  wire decide_drr = !dec_valid && !pick_latency[3] && pick_drr[3] && !refill_busy;
  wire decide_dispatch = decide_latency || decide_drr;

  // fire
  wire [JOB_WIDTH-1:0] fire_head_job = qm_head_job[JOB_WIDTH*dec_queue+:JOB_WIDTH];
  // A fire waits while a returned job of its queue is being taken, so that
  // the returned job is popped first. It goes ahead when tf_qm's return slot
  // of that queue is full, because the job in that slot is then the head.
  wire return_meets_fire = ret_valid && sch_return_ready && (ret_queue == dec_queue);
  wire fire_dispatch = dec_valid && !dec_preempt && !out_valid && !return_meets_fire;
  wire fire_take = fire_dispatch && qm_head_valid[dec_queue];
  wire fire_drop = fire_dispatch && !qm_head_valid[dec_queue];
  wire preempt_try = dec_valid && dec_preempt && dec_read_done && !out_valid && !ret_valid;
  wire preempt_take = preempt_try && eng_cancel_ready[dec_slot_index[2:1]];
  wire [JOB_WIDTH-1:0] slot_job_read;
  wire slot_read = dec_valid && dec_preempt && !dec_read_done;

  wire cmd_take = out_valid && cmd_ready;
  wire dispatch_take = cmd_take && !out_cancel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid <= 1'b0;
      dec_preempt <= 1'b0;
      dec_read_done <= 1'b0;
      dec_latency <= 1'b0;
      dec_queue <= 3'd0;
      dec_slot_index <= 3'd0;
      sch_drr_last <= 3'd0;
      sch_latency_last <= 3'd0;
    end else begin
      if (decide_dispatch) begin
        dec_valid <= 1'b1;
        dec_preempt <= 1'b0;
        dec_latency <= decide_latency;
        dec_queue <= decide_latency ? pick_latency[2:0] : pick_drr[2:0];
        dec_slot_index <= pick_slot_index;
        if (decide_latency) begin
          sch_latency_last <= pick_latency[2:0];
        end else begin
          sch_drr_last <= pick_drr[2:0];
        end
      end else if (decide_preempt) begin
        dec_valid <= 1'b1;
        dec_preempt <= 1'b1;
        dec_read_done <= 1'b0;
        dec_latency <= 1'b1;
        dec_queue <= pick_latency[2:0];
        dec_slot_index <= pre_slot_index;
      end else begin
        if (slot_read) begin
          dec_read_done <= 1'b1;
        end
        if (fire_dispatch || preempt_try) begin
          dec_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_cancel <= 1'b0;
      out_charged <= 1'b0;
      out_slot_index <= 3'd0;
      ret_valid <= 1'b0;
      ret_queue <= 3'd0;
    end else begin
      if (fire_take) begin
        out_valid <= 1'b1;
        out_cancel <= 1'b0;
        out_charged <= !dec_latency;
        out_slot_index <= dec_slot_index;
      end else if (preempt_take) begin
        out_valid <= 1'b1;
        out_cancel <= 1'b1;
        out_charged <= 1'b0;
        out_slot_index <= dec_slot_index;
      end else if (cmd_take) begin
        out_valid <= 1'b0;
      end

      if (preempt_take) begin
        ret_valid <= 1'b1;
        ret_queue <= slot_job_read[QUEUE_LSB+:TF_QUEUE_WIDTH];
      end else if (sch_return_ready) begin
        ret_valid <= 1'b0;
      end
    end
  end

  // job words, unreset datapath
  always @(posedge clk) begin
    if (fire_take) begin
      out_job <= fire_head_job;
    end else if (preempt_take) begin
      out_job <= slot_job_read;
    end
    if (preempt_take) begin
      ret_job <= slot_job_read;
    end
  end

  generate
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin : g_pop
      assign sch_head_pop[queue] = fire_take && (dec_queue == queue);
    end
  endgenerate

  // Ports

  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine_ports
      assign sch_job_valid[engine] = dispatch_take && (out_slot_index[2:1] == engine);
      assign sch_cancel_valid[engine] = preempt_try && (dec_slot_index[2:1] == engine);
    end
  endgenerate

  assign sch_job_slot = out_slot_index[0];
  assign sch_job_word = out_job;
  assign sch_cancel_slot = dec_slot_index[0];
  assign cmd_valid = out_valid;
  assign cmd_job = out_job;
  assign cmd_engine = out_slot_index[2:1];
  assign cmd_slot = out_slot_index[0];
  assign cmd_cancel = out_cancel;
  assign sch_return_valid = ret_valid;
  assign sch_return_job = ret_job;

  // Job words of the dispatched slots, read back for a preemption

  tf_ram_1r1w #(
      .WIDTH(JOB_WIDTH),
      .DEPTH(SLOTS)
  ) u_slot_jobs (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (dispatch_take),
      .write_address(out_slot_index[$clog2(SLOTS)-1:0]),
      .write_data   (out_job),
      .read_enable  (slot_read),
      .read_address (dec_slot_index[$clog2(SLOTS)-1:0]),
      .read_data    (slot_job_read)
  );

  // Table tag invalidation

  reg        inv_valid;
  reg [ 2:0] inv_queue;
  reg [39:0] inv_address;
  reg [13:0] inv_k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_valid <= 1'b0;
      inv_queue <= 3'd0;
      inv_address <= 40'd0;
      inv_k <= 14'd0;
    end else begin
      inv_valid <= dispatch_take && out_job[DESC0+TF_D0_ILV_BIT] && !out_job[DESC0+TF_D0_REUSE_BIT];
      if (dispatch_take) begin
        inv_queue <= out_job[QUEUE_LSB+:TF_QUEUE_WIDTH];
        inv_address <= {out_job[TABLE_HI_LSB+:8], out_job[TABLE_LO_LSB+5+:27], 5'd0};
        inv_k <= out_job[K_LSB+:TF_K_WIDTH];
      end
    end
  end

  assign sch_invalidate_valid = inv_valid;
  assign sch_invalidate_queue = inv_queue;
  assign sch_invalidate_address = inv_address;
  assign sch_invalidate_k = inv_k;

  // Charge H (K / 8 + C), two stages after the fire

  reg                     charge_valid_s1;
  reg                     charge_charged_s1;
  reg  [             2:0] charge_slot_s1;
  reg  [             6:0] charge_handle_s1;
  reg  [            11:0] charge_sum_s1;
  reg  [             3:0] charge_iter_s1;
  reg                     charge_valid_s2;
  reg                     charge_charged_s2;
  reg  [             2:0] charge_slot_s2;
  reg  [             6:0] charge_handle_s2;
  reg  [CHARGE_WIDTH-1:0] charge_s2;
  reg                     fire_take_d;

  wire [            15:0] charge_product_s1 = charge_iter_s1 * charge_sum_s1;
  wire [             3:0] job_desc_iter = out_job[DESC0+TF_D0_ITER_LSB+:TF_D0_ITER_WIDTH];
  wire [             3:0] job_queue_iter_raw = out_job[QUEUE_ITER_LSB+:TF_ITER_WIDTH];
  wire [             3:0] job_queue_iter = (job_queue_iter_raw == 4'd0) ? 4'd1 : job_queue_iter_raw;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_take_d <= 1'b0;
      charge_valid_s1 <= 1'b0;
      charge_charged_s1 <= 1'b0;
      charge_slot_s1 <= 3'd0;
      charge_handle_s1 <= 7'd0;
      charge_sum_s1 <= 12'd0;
      charge_iter_s1 <= 4'd0;
      charge_valid_s2 <= 1'b0;
      charge_charged_s2 <= 1'b0;
      charge_slot_s2 <= 3'd0;
      charge_handle_s2 <= 7'd0;
      charge_s2 <= {CHARGE_WIDTH{1'b0}};
    end else begin
      fire_take_d <= fire_take;

      charge_valid_s1 <= fire_take_d;
      if (fire_take_d) begin
        charge_charged_s1 <= out_charged;
        charge_slot_s1 <= out_slot_index;
        charge_handle_s1 <= out_job[HANDLE_LSB+:TF_JOB_HANDLE_WIDTH];
        charge_sum_s1 <= {1'b0, out_job[K_LSB+3+:11]} + {4'd0, qm_half_iteration_cost};
        charge_iter_s1 <= (job_desc_iter != 4'd0 && job_desc_iter < job_queue_iter) ?
            job_desc_iter : job_queue_iter;
      end

      charge_valid_s2 <= charge_valid_s1;
      if (charge_valid_s1) begin
        charge_charged_s2 <= charge_charged_s1;
        charge_slot_s2 <= charge_slot_s1;
        charge_handle_s2 <= charge_handle_s1;
        charge_s2 <= {charge_product_s1, 1'b0};
      end
    end
  end

  // Estimate per job handle, for the correction at its end

  wire [CHARGE_WIDTH:0] estimate_read;

  tf_ram_1r1w #(
      .WIDTH(CHARGE_WIDTH + 1),
      .DEPTH(1 << TF_JOB_HANDLE_WIDTH)
  ) u_estimates (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (charge_valid_s2),
      .write_address(charge_handle_s2),
      .write_data   ({charge_charged_s2, charge_s2}),
      .read_enable  (end_valid && end_ready),
      .read_address (end_handle),
      .read_data    (estimate_read)
  );

  // Correction by estimate - actual, clamped

  reg                                end_valid_s1;
  reg         [                 2:0] end_queue_s1;
  reg         [                31:0] end_cycles_s1;
  reg                                end_valid_s2;
  reg         [                 2:0] end_queue_s2;
  reg signed  [                33:0] end_difference_s2;
  reg                                end_valid_s3;
  reg         [                 2:0] end_queue_s3;
  reg signed  [CORRECTION_WIDTH-1:0] end_correction_s3;

  wire signed [                33:0] clamp_high = {18'd0, qm_correction_clamp};
  wire signed [                33:0] clamp_low = -clamp_high;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_s1 <= 1'b0;
      end_queue_s1 <= 3'd0;
      end_cycles_s1 <= 32'd0;
      end_valid_s2 <= 1'b0;
      end_queue_s2 <= 3'd0;
      end_difference_s2 <= 34'sd0;
      end_valid_s3 <= 1'b0;
      end_queue_s3 <= 3'd0;
      end_correction_s3 <= {CORRECTION_WIDTH{1'b0}};
    end else begin
      end_valid_s1 <= end_valid && end_ready;
      if (end_valid && end_ready) begin
        end_queue_s1  <= end_handle[6:4];
        end_cycles_s1 <= end_cycles;
      end

      end_valid_s2 <= end_valid_s1 && estimate_read[CHARGE_WIDTH];
      if (end_valid_s1) begin
        end_queue_s2 <= end_queue_s1;
        end_difference_s2 <= $signed(
            {17'd0, estimate_read[CHARGE_WIDTH-1:0]}
        ) - $signed(
            {2'd0, end_cycles_s1}
        );
      end

      end_valid_s3 <= end_valid_s2;
      if (end_valid_s2) begin
        end_queue_s3 <= end_queue_s2;
        if (end_difference_s2 > clamp_high) begin
          end_correction_s3 <= clamp_high[CORRECTION_WIDTH-1:0];
        end else if (end_difference_s2 < clamp_low) begin
          end_correction_s3 <= clamp_low[CORRECTION_WIDTH-1:0];
        end else begin
          end_correction_s3 <= end_difference_s2[CORRECTION_WIDTH-1:0];
        end
      end
    end
  end

  // Refund of a preempted job, applied the cycle after

  reg                     refund_valid;
  reg  [             2:0] refund_queue;
  reg  [CHARGE_WIDTH-1:0] refund_charge;

  wire [             2:0] preempt_queue = sch_slot_queue[3*dec_slot_index+:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refund_valid  <= 1'b0;
      refund_queue  <= 3'd0;
      refund_charge <= {CHARGE_WIDTH{1'b0}};
    end else begin
      refund_valid <= preempt_take && sch_slot_charged[dec_slot_index];
      if (preempt_take) begin
        refund_queue  <= preempt_queue;
        refund_charge <= sch_slot_charge[CHARGE_WIDTH*dec_slot_index+:CHARGE_WIDTH];
      end
    end
  end

  // Refill by weight x quantum x 2^s. Stage 1 compares every queue and
  // shift at once, stage 2 takes the smallest shift, stage 3 forms the
  // saturated amounts and stage 4 adds them.

  reg [             QUEUES-1:0] refill_mask;
  reg [          QUEUES*25-1:0] refill_need;
  reg [          QUEUES*25-1:0] refill_need_next;
  reg [                    3:0] refill_stage;
  reg [             SHIFTS-1:0] refill_any_s2;
  reg [                    3:0] refill_shift_s3;
  reg [QUEUES*REFILL_WIDTH-1:0] refill_amount_s4;
  reg [QUEUES*REFILL_WIDTH-1:0] refill_amount;
  reg [             SHIFTS-1:0] refill_any;
  reg [                    3:0] refill_shift;
  reg [                   39:0] refill_scaled;
  reg [                   39:0] refill_step;
  reg [                   24:0] refill_negative;

  assign refill_busy = |refill_stage;

  wire refill_start = !refill_busy && !dec_valid && !(|sch_held) && (|sch_drr_eligible) &&
      !(|sch_drr_candidates);

  always @(*) begin
    refill_any = {SHIFTS{1'b0}};
    for (refill_queue = 0; refill_queue < QUEUES; refill_queue = refill_queue + 1) begin
      refill_negative = -{sch_deficit[refill_queue][DEFICIT_WIDTH-1], sch_deficit[refill_queue]};
      refill_need_next[25*refill_queue+:25] = refill_negative;
      for (
          refill_shift_index = 0;
          refill_shift_index < SHIFTS;
          refill_shift_index = refill_shift_index + 1
      ) begin
        refill_step = {16'd0, sch_quantum_v[PRODUCT_WIDTH*refill_queue+:PRODUCT_WIDTH]} <<
            refill_shift_index;
        if (refill_mask[refill_queue] && refill_step > {15'd0, refill_need[25*refill_queue+:25]}) begin
          refill_any[refill_shift_index] = 1'b1;
        end
      end
      refill_scaled = {16'd0, sch_quantum_v[PRODUCT_WIDTH*refill_queue+:PRODUCT_WIDTH]} <<
          refill_shift_s3;
      refill_amount[REFILL_WIDTH*refill_queue+:REFILL_WIDTH] =
          (|refill_scaled[39:REFILL_WIDTH-1]) ? {1'b0, {(REFILL_WIDTH - 1) {1'b1}}} :
          refill_scaled[REFILL_WIDTH-1:0];
    end
    // no shift reaches a positive deficit, so add the largest
    refill_shift = 4'd15;
    for (
        refill_shift_index = SHIFTS - 1;
        refill_shift_index >= 0;
        refill_shift_index = refill_shift_index - 1
    ) begin
      if (refill_any_s2[refill_shift_index]) begin
        refill_shift = refill_shift_index[3:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_stage <= 4'd0;
      refill_mask <= {QUEUES{1'b0}};
      refill_need <= {QUEUES * 25{1'b0}};
      refill_any_s2 <= {SHIFTS{1'b0}};
      refill_shift_s3 <= 4'd0;
      refill_amount_s4 <= {QUEUES * REFILL_WIDTH{1'b0}};
    end else begin
      refill_stage <= {refill_stage[2:0], refill_start};
      if (refill_start) begin
        refill_mask <= sch_drr_eligible[QUEUES-1:0];
        refill_need <= refill_need_next;
      end
      if (refill_stage[0]) begin
        refill_any_s2 <= refill_any;
      end
      if (refill_stage[1]) begin
        refill_shift_s3 <= refill_shift;
      end
      if (refill_stage[2]) begin
        refill_amount_s4 <= refill_amount;
      end
    end
  end

  // Deficits, in-flight counts and hold counters

  reg signed [SUM_WIDTH-1:0] deficit_sum;
  reg [QUEUES*DEFICIT_WIDTH-1:0] deficit_next;
  reg [QUEUES*5-1:0] inflight_next;
  reg [QUEUES-1:0] hold_start;
  wire [2:0] decide_queue = decide_latency ? pick_latency[2:0] : pick_drr[2:0];

  always @(*) begin
    for (deficit_queue = 0; deficit_queue < QUEUES; deficit_queue = deficit_queue + 1) begin
      deficit_sum = {
        {(SUM_WIDTH - DEFICIT_WIDTH) {sch_deficit[deficit_queue][DEFICIT_WIDTH-1]}},
        sch_deficit[deficit_queue]
      };
      if (charge_valid_s2 && charge_charged_s2 && charge_handle_s2[6:4] == deficit_queue[2:0]) begin
        deficit_sum = deficit_sum - $signed({{(SUM_WIDTH - CHARGE_WIDTH) {1'b0}}, charge_s2});
      end
      if (end_valid_s3 && end_queue_s3 == deficit_queue[2:0]) begin
        deficit_sum = deficit_sum + $signed({{(SUM_WIDTH - CORRECTION_WIDTH) {
            end_correction_s3[CORRECTION_WIDTH-1]}}, end_correction_s3});
      end
      if (refund_valid && refund_queue == deficit_queue[2:0]) begin
        deficit_sum = deficit_sum + $signed({{(SUM_WIDTH - CHARGE_WIDTH) {1'b0}}, refund_charge});
      end
      if (refill_stage[3] && refill_mask[deficit_queue]) begin
        deficit_sum = deficit_sum + $signed({{(SUM_WIDTH - REFILL_WIDTH) {1'b0}},
            refill_amount_s4[REFILL_WIDTH*deficit_queue+:REFILL_WIDTH]});
      end
      if (deficit_sum > SUM_MAX) begin
        deficit_sum = SUM_MAX;
      end else if (deficit_sum < SUM_MIN) begin
        deficit_sum = SUM_MIN;
      end
      // Only a positive deficit is dropped when the queue runs dry, and only
      // once its last charge has landed. A negative one is repaid by refills.
      if (!sch_head_valid_v[deficit_queue] && !sch_held[deficit_queue] &&
          !(dec_valid && dec_queue == deficit_queue[2:0]) &&
          !(ret_valid && ret_queue == deficit_queue[2:0]) && deficit_sum > 0) begin
        deficit_sum = {SUM_WIDTH{1'b0}};
      end
      deficit_next[DEFICIT_WIDTH*deficit_queue+:DEFICIT_WIDTH] = deficit_sum[DEFICIT_WIDTH-1:0];

      inflight_next[5*deficit_queue+:5] = sch_inflight[deficit_queue] +
          {4'd0, decide_dispatch && decide_queue == deficit_queue[2:0]} -
          {4'd0, fire_drop && dec_queue == deficit_queue[2:0]} -
          {4'd0, preempt_take && preempt_queue == deficit_queue[2:0]} -
          {4'd0, end_valid_s1 && end_queue_s1 == deficit_queue[2:0]};

      hold_start[deficit_queue] = (fire_take && dec_queue == deficit_queue[2:0]) ||
          (ret_valid && sch_return_ready && ret_queue == deficit_queue[2:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (state_queue = 0; state_queue < QUEUES; state_queue = state_queue + 1) begin
        sch_deficit[state_queue] <= {DEFICIT_WIDTH{1'b0}};
        sch_inflight[state_queue] <= 5'd0;
        sch_hold[state_queue] <= 2'd0;
      end
    end else begin
      for (state_queue = 0; state_queue < QUEUES; state_queue = state_queue + 1) begin
        sch_deficit[state_queue]  <= deficit_next[DEFICIT_WIDTH*state_queue+:DEFICIT_WIDTH];
        sch_inflight[state_queue] <= inflight_next[5*state_queue+:5];
        if (hold_start[state_queue]) begin
          sch_hold[state_queue] <= HOLD_CYCLES;
        end else if (sch_held[state_queue]) begin
          sch_hold[state_queue] <= sch_hold[state_queue] - 2'd1;
        end
      end
    end
  end

  // Slot bookkeeping and the running job estimate of each engine

  wire [SLOTS-1:0] sch_started_rise = eng_slot_started & ~sch_started_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_claim <= {SLOTS{1'b0}};
      sch_slot_latency <= {SLOTS{1'b0}};
      sch_slot_charged <= {SLOTS{1'b0}};
      sch_slot_queue <= {SLOTS * 3{1'b0}};
      sch_slot_charge <= {SLOTS * CHARGE_WIDTH{1'b0}};
      sch_started_d <= {SLOTS{1'b0}};
      sch_preempted <= {ENGINES{1'b0}};
      sch_remaining <= {ENGINES * REMAIN_WIDTH{1'b0}};
    end else begin
      sch_started_d <= eng_slot_started;
      for (claim_slot = 0; claim_slot < SLOTS; claim_slot = claim_slot + 1) begin
        if (decide_dispatch && pick_slot_index == claim_slot[2:0]) begin
          sch_claim[claim_slot] <= 1'b1;
        end else if (eng_slot_busy[claim_slot] ||
                     (fire_drop && dec_slot_index == claim_slot[2:0])) begin
          sch_claim[claim_slot] <= 1'b0;
        end
        if (fire_take && dec_slot_index == claim_slot[2:0]) begin
          sch_slot_latency[claim_slot] <= dec_latency;
          sch_slot_charged[claim_slot] <= !dec_latency;
          sch_slot_queue[3*claim_slot+:3] <= dec_queue;
        end
        if (charge_valid_s2 && charge_slot_s2 == claim_slot[2:0]) begin
          sch_slot_charge[CHARGE_WIDTH*claim_slot+:CHARGE_WIDTH] <= charge_s2;
        end
      end
      for (claim_engine = 0; claim_engine < ENGINES; claim_engine = claim_engine + 1) begin
        if (sch_started_rise[2*claim_engine]) begin
          sch_remaining[REMAIN_WIDTH*claim_engine+:REMAIN_WIDTH] <=
              sch_slot_charge[CHARGE_WIDTH*(2*claim_engine)+:CHARGE_WIDTH];
        end else if (sch_started_rise[2*claim_engine+1]) begin
          sch_remaining[REMAIN_WIDTH*claim_engine+:REMAIN_WIDTH] <=
              sch_slot_charge[CHARGE_WIDTH*(2*claim_engine+1)+:CHARGE_WIDTH];
        end else if (sch_remaining[REMAIN_WIDTH*claim_engine+:REMAIN_WIDTH] != 0) begin
          sch_remaining[REMAIN_WIDTH*claim_engine+:REMAIN_WIDTH] <=
              sch_remaining[REMAIN_WIDTH*claim_engine+:REMAIN_WIDTH] - 1'b1;
        end
        if (sch_started_rise[2*claim_engine] || sch_started_rise[2*claim_engine+1]) begin
          sch_preempted[claim_engine] <= 1'b0;
        end else if (preempt_take && dec_slot_index[2:1] == claim_engine[1:0]) begin
          sch_preempted[claim_engine] <= 1'b1;
        end
      end
    end
  end

endmodule
