// Job scheduler. We match the jobs at the queue heads with free engine slots,
// the encoder and the demap job unit, latency-class queues first and the others
// by deficit round robin. A decision is registered and fires the next cycle
// into the output register, which offers the job on the port of its resource.
// A latency decode job that finds no free slot cancels the preloaded job of the
// engine whose running job has the fewest estimated cycles left, and we return
// that job to its queue.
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

    // engine slots, slot s of engine e at 2e + s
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

    // encoder
    output                 sch_enc_job_valid,
    input                  enc_job_ready,
    output [JOB_WIDTH-1:0] sch_enc_job_word,
    input                  enc_unit_busy,

    // demap job unit
    output                 sch_dmp_job_valid,
    input                  dmp_job_ready,
    output [JOB_WIDTH-1:0] sch_dmp_job_word,
    input                  dmp_unit_busy,

    // preempted job back to tf_qm
    output                 sch_return_valid,
    input                  sch_return_ready,
    output [JOB_WIDTH-1:0] sch_return_job,

    // end reports taken by tf_qm
    input        end_valid,
    input        end_ready,
    input [ 6:0] end_handle,
    input [ 3:0] end_status,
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
  localparam CHARGE_WIDTH = 19;
  localparam PRODUCT_WIDTH = 24;
  localparam [3:0] RESOURCE_ENC = SLOTS;
  localparam [3:0] RESOURCE_DMP = SLOTS + 1;

  // job word fields
  localparam QUEUE_LSB = TF_JOB_HANDLE_LSB + TF_JOB_ENTRY_WIDTH;
  localparam DESC0 = TF_JOB_DESC_LSB;
  localparam K_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_K;
  localparam TABLE_LO_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_TABLE_LO;
  localparam TABLE_HI_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_TABLE_HI;

  integer head_queue;
  integer eligible_queue;
  integer pending_queue;

  // round-robin pick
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

  // registered view of the queues
  reg [              QUEUES-1:0] sch_head_valid_v;
  reg [              QUEUES-1:0] sch_head_decode_v;
  reg [              QUEUES-1:0] sch_head_encode_v;
  reg [              QUEUES-1:0] sch_head_demap_v;
  reg [              QUEUES-1:0] sch_latency_v;
  reg [            QUEUES*4-1:0] sch_cap_v;
  reg [QUEUES*PRODUCT_WIDTH-1:0] sch_quantum_v;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_head_valid_v <= {QUEUES{1'b0}};
      sch_head_decode_v <= {QUEUES{1'b0}};
      sch_head_encode_v <= {QUEUES{1'b0}};
      sch_head_demap_v <= {QUEUES{1'b0}};
      sch_latency_v <= {QUEUES{1'b0}};
      sch_cap_v <= {QUEUES * 4{1'b0}};
      sch_quantum_v <= {QUEUES * PRODUCT_WIDTH{1'b0}};
    end else begin
      sch_head_valid_v <= qm_head_valid;
      sch_latency_v <= qm_latency_class;
      for (head_queue = 0; head_queue < QUEUES; head_queue = head_queue + 1) begin
        sch_head_decode_v[head_queue] <=
            qm_head_job[JOB_WIDTH*head_queue+DESC0+TF_D0_OP_LSB+:TF_D0_OP_WIDTH] == TF_OP_DECODE;
        sch_head_encode_v[head_queue] <=
            qm_head_job[JOB_WIDTH*head_queue+DESC0+TF_D0_OP_LSB+:TF_D0_OP_WIDTH] == TF_OP_ENCODE;
        sch_head_demap_v[head_queue] <=
            qm_head_job[JOB_WIDTH*head_queue+DESC0+TF_D0_OP_LSB+:TF_D0_OP_WIDTH] == TF_OP_DEMAP;
        sch_cap_v[4*head_queue+:4] <= (qm_inflight_cap[4*head_queue+:4] == 4'd0) ?
            4'd1 : qm_inflight_cap[4*head_queue+:4];
        // a weight or quantum of 0 acts as 1, as a cap of 0 does
        sch_quantum_v[PRODUCT_WIDTH*head_queue+:PRODUCT_WIDTH] <=
            {16'd0, (qm_weight[8*head_queue+:8] == 8'd0) ? 8'd1 : qm_weight[8*head_queue+:8]} *
            {8'd0, (qm_drr_quantum == 16'd0) ? 16'd1 : qm_drr_quantum};
      end
    end
  end

  // decision and output registers
  reg                             dec_valid;
  reg                             dec_preempt;
  reg                             dec_read_done;
  reg                             dec_latency;
  reg  [                     2:0] dec_queue;
  reg  [                     3:0] dec_resource;

  reg                             out_valid;
  reg                             out_cancel;
  reg                             out_charged;
  reg  [                     3:0] out_resource;
  reg  [           JOB_WIDTH-1:0] out_job;

  reg                             ret_valid;
  reg  [                     2:0] ret_queue;
  reg  [           JOB_WIDTH-1:0] ret_job;

  // resources
  wire                            sch_enc_free;
  wire                            sch_dmp_free;
  wire                            pick_slot_valid;
  wire [                     2:0] pick_slot_index;
  wire                            pre_valid;
  wire [                     2:0] pre_slot_index;
  wire                            preempt_charged;
  wire [                     2:0] preempt_queue;
  wire [        CHARGE_WIDTH-1:0] preempt_charge;

  // per-queue state
  wire [              QUEUES-1:0] sch_positive;
  wire [              QUEUES-1:0] sch_under_cap;
  wire [              QUEUES-1:0] sch_held;
  wire                            refill_busy;

  // flattened copies, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUES*DEFICIT_WIDTH-1:0] sch_deficit_flat;
  wire [            QUEUES*5-1:0] sch_inflight_flat;
  /* verilator lint_on UNUSEDSIGNAL */

  // eligibility
  reg  [              QUEUES-1:0] sch_eligible;
  reg  [              QUEUES-1:0] sch_resource_free;
  reg  [                     7:0] sch_latency_candidates;
  reg  [                     7:0] sch_preempt_candidates;
  reg  [                     7:0] sch_drr_eligible;
  reg  [                     7:0] sch_drr_candidates;

  always @(*) begin
    sch_latency_candidates = 8'd0;
    sch_preempt_candidates = 8'd0;
    sch_drr_eligible = 8'd0;
    for (eligible_queue = 0; eligible_queue < QUEUES; eligible_queue = eligible_queue + 1) begin
      sch_resource_free[eligible_queue] =
          (sch_head_decode_v[eligible_queue] && pick_slot_valid) ||
          (sch_head_encode_v[eligible_queue] && sch_enc_free) ||
          (sch_head_demap_v[eligible_queue] && sch_dmp_free);
      sch_eligible[eligible_queue] = sch_head_valid_v[eligible_queue] &&
          sch_under_cap[eligible_queue] && !sch_held[eligible_queue] &&
          !(dec_valid && dec_queue == eligible_queue[2:0]);
      sch_latency_candidates[eligible_queue] = sch_eligible[eligible_queue] &&
          sch_latency_v[eligible_queue] && sch_resource_free[eligible_queue];
      sch_preempt_candidates[eligible_queue] = sch_eligible[eligible_queue] &&
          sch_latency_v[eligible_queue] && sch_head_decode_v[eligible_queue] && !pick_slot_valid;
      sch_drr_eligible[eligible_queue] = sch_eligible[eligible_queue] &&
          !sch_latency_v[eligible_queue] && sch_resource_free[eligible_queue];
    end
    sch_drr_candidates = sch_drr_eligible & {{(8 - QUEUES) {1'b0}}, sch_positive};
  end

  // decisions
  reg [2:0] sch_drr_last;
  reg [2:0] sch_latency_last;

  wire [3:0] pick_latency = rr_pick(sch_latency_candidates, sch_latency_last);
  wire [3:0] pick_preempt = rr_pick(sch_preempt_candidates, sch_latency_last);
  wire [3:0] pick_drr = rr_pick(sch_drr_candidates, sch_drr_last);

  // one decision at a time
  wire decide_latency = !dec_valid && pick_latency[3];
  wire decide_preempt = !dec_valid && !pick_latency[3] && pick_preempt[3] && pre_valid &&
      !ret_valid;
  wire decide_drr = !dec_valid && !pick_latency[3] && !decide_preempt && pick_drr[3] &&
      !refill_busy;
  wire decide_dispatch = decide_latency || decide_drr;
  wire [2:0] decide_queue = decide_latency ? pick_latency[2:0] : pick_drr[2:0];
  reg [3:0] decide_resource;

  always @(*) begin
    if (sch_head_encode_v[decide_queue]) begin
      decide_resource = RESOURCE_ENC;
    end else if (sch_head_demap_v[decide_queue]) begin
      decide_resource = RESOURCE_DMP;
    end else begin
      decide_resource = {1'b0, pick_slot_index};
    end
  end

  // fire
  wire [JOB_WIDTH-1:0] fire_head_job = qm_head_job[JOB_WIDTH*dec_queue+:JOB_WIDTH];
  // We hold a fire while a returned job of its queue is being taken, so the
  // returned job is popped first. A full return slot of that queue in tf_qm
  // lets the fire go ahead, because the job in the slot is then the head.
  wire return_meets_fire = ret_valid && sch_return_ready && (ret_queue == dec_queue);
  wire fire_dispatch = dec_valid && !dec_preempt && !out_valid && !return_meets_fire;
  wire fire_take = fire_dispatch && qm_head_valid[dec_queue];
  wire fire_drop = fire_dispatch && !qm_head_valid[dec_queue];
  wire preempt_try = dec_valid && dec_preempt && dec_read_done && !out_valid && !ret_valid;
  wire preempt_take = preempt_try && eng_cancel_ready[dec_resource[2:1]];
  wire [JOB_WIDTH-1:0] slot_job_read;
  wire slot_read = dec_valid && dec_preempt && !dec_read_done;

  // output handshakes
  wire out_to_enc = (out_resource == RESOURCE_ENC);
  wire out_to_dmp = (out_resource == RESOURCE_DMP);
  wire out_to_slot = !out_to_enc && !out_to_dmp;
  wire cmd_take = out_valid && out_to_slot && cmd_ready;
  wire dispatch_take = cmd_take && !out_cancel;
  wire enc_take = out_valid && out_to_enc && enc_job_ready;
  wire dmp_take = out_valid && out_to_dmp && dmp_job_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid <= 1'b0;
      dec_preempt <= 1'b0;
      dec_read_done <= 1'b0;
      dec_latency <= 1'b0;
      dec_queue <= 3'd0;
      dec_resource <= 4'd0;
      sch_drr_last <= 3'd0;
      sch_latency_last <= 3'd0;
    end else begin
      if (decide_dispatch) begin
        dec_valid <= 1'b1;
        dec_preempt <= 1'b0;
        dec_latency <= decide_latency;
        dec_queue <= decide_queue;
        dec_resource <= decide_resource;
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
        dec_queue <= pick_preempt[2:0];
        dec_resource <= {1'b0, pre_slot_index};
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
      out_resource <= 4'd0;
      ret_valid <= 1'b0;
      ret_queue <= 3'd0;
    end else begin
      if (fire_take) begin
        out_valid <= 1'b1;
        out_cancel <= 1'b0;
        out_charged <= !dec_latency;
        out_resource <= dec_resource;
      end else if (preempt_take) begin
        out_valid <= 1'b1;
        out_cancel <= 1'b1;
        out_charged <= 1'b0;
        out_resource <= dec_resource;
      end else if (cmd_take || enc_take || dmp_take) begin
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

  genvar queue;
  generate
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin : g_pop
      assign sch_head_pop[queue] = fire_take && (dec_queue == queue);
    end
  endgenerate

  // ports
  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine_ports
      assign sch_job_valid[engine] = dispatch_take && (out_resource[2:1] == engine);
      assign sch_cancel_valid[engine] = preempt_try && (dec_resource[2:1] == engine);
    end
  endgenerate

  assign sch_job_slot = out_resource[0];
  assign sch_job_word = out_job;
  assign sch_cancel_slot = dec_resource[0];
  assign cmd_valid = out_valid && out_to_slot;
  assign cmd_job = out_job;
  assign cmd_engine = out_resource[2:1];
  assign cmd_slot = out_resource[0];
  assign cmd_cancel = out_cancel;
  assign sch_enc_job_valid = out_valid && out_to_enc;
  assign sch_enc_job_word = out_job;
  assign sch_dmp_job_valid = out_valid && out_to_dmp;
  assign sch_dmp_job_word = out_job;
  assign sch_return_valid = ret_valid;
  assign sch_return_job = ret_job;

  // job words of the slots
  tf_ram_1r1w #(
      .WIDTH(JOB_WIDTH),
      .DEPTH(SLOTS)
  ) u_slot_jobs (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (dispatch_take),
      .write_address(out_resource[$clog2(SLOTS)-1:0]),
      .write_data   (out_job),
      .read_enable  (slot_read),
      .read_address (dec_resource[$clog2(SLOTS)-1:0]),
      .read_data    (slot_job_read)
  );

  // table tag invalidation
  reg         inv_valid;
  reg  [ 2:0] inv_queue;
  reg  [39:0] inv_address;
  reg  [13:0] inv_k;

  wire        inv_take = dispatch_take || enc_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_valid <= 1'b0;
      inv_queue <= 3'd0;
      inv_address <= 40'd0;
      inv_k <= 14'd0;
    end else begin
      inv_valid <= inv_take && out_job[DESC0+TF_D0_ILV_BIT] && !out_job[DESC0+TF_D0_REUSE_BIT];
      if (inv_take) begin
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

  // charge
  reg                     fire_take_d;
  wire                    charge_valid;
  wire                    charge_charged;
  wire [             3:0] charge_resource;
  wire [             6:0] charge_handle;
  wire [CHARGE_WIDTH-1:0] charge_amount;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_take_d <= 1'b0;
    end else begin
      fire_take_d <= fire_take;
    end
  end

  tf_sch_charge #(
      .JOB_WIDTH   (JOB_WIDTH),
      .CHARGE_WIDTH(CHARGE_WIDTH)
  ) u_charge (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .start                 (fire_take_d),
      .job                   (out_job),
      .charged               (out_charged),
      .resource              (out_resource),
      .qm_half_iteration_cost(qm_half_iteration_cost),
      .charge_valid          (charge_valid),
      .charge_charged        (charge_charged),
      .charge_resource       (charge_resource),
      .charge_handle         (charge_handle),
      .charge_amount         (charge_amount)
  );

  // refund of a preempted job
  reg                    refund_valid;
  reg [             2:0] refund_queue;
  reg [CHARGE_WIDTH-1:0] refund_charge;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refund_valid  <= 1'b0;
      refund_queue  <= 3'd0;
      refund_charge <= {CHARGE_WIDTH{1'b0}};
    end else begin
      refund_valid <= preempt_take && preempt_charged;
      if (preempt_take) begin
        refund_queue  <= preempt_queue;
        refund_charge <= preempt_charge;
      end
    end
  end

  // slots and units
  tf_sch_slots #(
      .ENGINES     (ENGINES),
      .CHARGE_WIDTH(CHARGE_WIDTH)
  ) u_slots (
      .clk             (clk),
      .rst_n           (rst_n),
      .eng_slot_busy   (eng_slot_busy),
      .eng_slot_started(eng_slot_started),
      .enc_unit_busy   (enc_unit_busy),
      .dmp_unit_busy   (dmp_unit_busy),
      .decide_valid    (decide_dispatch),
      .decide_resource (decide_resource),
      .fire_take       (fire_take),
      .fire_drop       (fire_drop),
      .fire_resource   (dec_resource),
      .fire_latency    (dec_latency),
      .fire_queue      (dec_queue),
      .charge_valid    (charge_valid),
      .charge_resource (charge_resource),
      .charge_amount   (charge_amount),
      .preempt_take    (preempt_take),
      .preempt_slot    (dec_resource[2:0]),
      .enc_free        (sch_enc_free),
      .dmp_free        (sch_dmp_free),
      .pick_slot_valid (pick_slot_valid),
      .pick_slot_index (pick_slot_index),
      .pre_valid       (pre_valid),
      .pre_slot_index  (pre_slot_index),
      .preempt_charged (preempt_charged),
      .preempt_queue   (preempt_queue),
      .preempt_charge  (preempt_charge)
  );

  // deficits
  reg [QUEUES-1:0] sch_pending;
  reg [QUEUES-1:0] hold_start;

  always @(*) begin
    for (pending_queue = 0; pending_queue < QUEUES; pending_queue = pending_queue + 1) begin
      sch_pending[pending_queue] = (dec_valid && dec_queue == pending_queue[2:0]) ||
          (ret_valid && ret_queue == pending_queue[2:0]);
      hold_start[pending_queue] = (fire_take && dec_queue == pending_queue[2:0]) ||
          (ret_valid && sch_return_ready && ret_queue == pending_queue[2:0]);
    end
  end

  wire refill_request = !dec_valid && !(|sch_held) && (|sch_drr_eligible) && !(|sch_drr_candidates);

  tf_sch_deficit #(
      .QUEUES      (QUEUES),
      .CHARGE_WIDTH(CHARGE_WIDTH)
  ) u_deficit (
      .clk                (clk),
      .rst_n              (rst_n),
      .head_valid         (sch_head_valid_v),
      .cap                (sch_cap_v),
      .quantum            (sch_quantum_v),
      .qm_correction_clamp(qm_correction_clamp),
      .pending            (sch_pending),
      .decide_valid       (decide_dispatch),
      .decide_queue       (decide_queue),
      .drop_valid         (fire_drop),
      .drop_queue         (dec_queue),
      .preempt_valid      (preempt_take),
      .preempt_queue      (preempt_queue),
      .hold_start         (hold_start),
      .charge_valid       (charge_valid),
      .charge_charged     (charge_charged),
      .charge_handle      (charge_handle),
      .charge_amount      (charge_amount),
      .refund_valid       (refund_valid),
      .refund_queue       (refund_queue),
      .refund_amount      (refund_charge),
      .end_valid          (end_valid),
      .end_ready          (end_ready),
      .end_handle         (end_handle),
      .end_status         (end_status),
      .end_cycles         (end_cycles),
      .refill_request     (refill_request),
      .refill_queues      (sch_drr_eligible[QUEUES-1:0]),
      .refill_busy        (refill_busy),
      .deficit_positive   (sch_positive),
      .under_cap          (sch_under_cap),
      .held               (sch_held),
      .deficit_flat       (sch_deficit_flat),
      .inflight_flat      (sch_inflight_flat)
  );

endmodule
