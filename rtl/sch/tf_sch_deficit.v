// Deficit bank of tf_sch. Each queue has a saturating signed deficit that takes
// the dispatch charges, the clamped end corrections, the refunds of preempted
// jobs and the refills. Beside it we keep the queue's jobs in flight and a hold
// counter that keeps it out of the choice while its charge is on its way.
module tf_sch_deficit #(
    parameter QUEUES = 8,
    parameter CHARGE_WIDTH = 19
) (
    input clk,
    input rst_n,

    // registered view of the queues
    input [   QUEUES-1:0] head_valid,
    input [ QUEUES*4-1:0] cap,
    input [QUEUES*24-1:0] quantum,
    input [         15:0] qm_correction_clamp,

    // decision or return pending
    input [QUEUES-1:0] pending,

    // in-flight events
    input              decide_valid,
    input [       2:0] decide_queue,
    input              drop_valid,
    input [       2:0] drop_queue,
    input              preempt_valid,
    input [       2:0] preempt_queue,
    input [QUEUES-1:0] hold_start,

    // charge of a dispatched job
    input                    charge_valid,
    input                    charge_charged,
    input [             6:0] charge_handle,
    input [CHARGE_WIDTH-1:0] charge_amount,

    // refund of a preempted job
    input                    refund_valid,
    input [             2:0] refund_queue,
    input [CHARGE_WIDTH-1:0] refund_amount,

    // end reports taken by tf_qm
    input        end_valid,
    input        end_ready,
    input [ 6:0] end_handle,
    input [ 3:0] end_status,
    input [31:0] end_cycles,

    // refill request
    input               refill_request,
    input  [QUEUES-1:0] refill_queues,
    output              refill_busy,

    output [   QUEUES-1:0] deficit_positive,
    output [   QUEUES-1:0] under_cap,
    output [   QUEUES-1:0] held,
    output [QUEUES*24-1:0] deficit_flat,
    output [ QUEUES*5-1:0] inflight_flat
);

  `include "tf_defs.vh"

  localparam DEFICIT_WIDTH = 24;
  localparam CORRECTION_WIDTH = 18;
  localparam SUM_WIDTH = 27;
  localparam PRODUCT_WIDTH = 24;
  localparam REFILL_WIDTH = 25;
  localparam SHIFTS = 16;
  localparam DIFFERENCE_WIDTH = 34;
  localparam HOLD_CYCLES = 2'd3;

  localparam signed [SUM_WIDTH-1:0] SUM_MAX = (1 <<< (DEFICIT_WIDTH - 1)) - 1;
  localparam signed [SUM_WIDTH-1:0] SUM_MIN = -(1 <<< (DEFICIT_WIDTH - 1));

  integer                        refill_queue;
  integer                        refill_shift_index;
  integer                        deficit_queue;
  integer                        state_queue;

  // per-queue state
  reg signed [DEFICIT_WIDTH-1:0] sch_deficit        [0:QUEUES-1];
  reg        [              4:0] sch_inflight       [0:QUEUES-1];
  reg        [              1:0] sch_hold           [0:QUEUES-1];

  genvar queue;
  generate
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin : g_queue_flags
      assign deficit_flat[DEFICIT_WIDTH*queue+:DEFICIT_WIDTH] = sch_deficit[queue];
      assign inflight_flat[5*queue+:5] = sch_inflight[queue];
      assign deficit_positive[queue] = (sch_deficit[queue] > 0);
      assign under_cap[queue] = sch_inflight[queue] < {1'b0, cap[4*queue+:4]};
      assign held[queue] = (sch_hold[queue] != 2'd0);
    end
  endgenerate

  // estimate per job handle
  wire [CHARGE_WIDTH:0] estimate_read;

  tf_ram_1r1w #(
      .WIDTH(CHARGE_WIDTH + 1),
      .DEPTH(1 << TF_JOB_HANDLE_WIDTH)
  ) u_estimates (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (charge_valid),
      .write_address(charge_handle),
      .write_data   ({charge_charged, charge_amount}),
      .read_enable  (end_valid && end_ready),
      .read_address (end_handle),
      .read_data    (estimate_read)
  );

  // clamped correction
  reg                                end_valid_s1;
  reg         [                 2:0] end_queue_s1;
  reg         [                31:0] end_cycles_s1;
  reg                                end_results_s1;
  reg                                end_valid_s2;
  reg         [                 2:0] end_queue_s2;
  reg signed  [DIFFERENCE_WIDTH-1:0] end_difference_s2;
  reg                                end_valid_s3;
  reg         [                 2:0] end_queue_s3;
  reg signed  [CORRECTION_WIDTH-1:0] end_correction_s3;

  wire signed [DIFFERENCE_WIDTH-1:0] clamp_high = {18'd0, qm_correction_clamp};
  wire signed [DIFFERENCE_WIDTH-1:0] clamp_low = -clamp_high;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_s1 <= 1'b0;
      end_queue_s1 <= 3'd0;
      end_cycles_s1 <= 32'd0;
      end_results_s1 <= 1'b0;
      end_valid_s2 <= 1'b0;
      end_queue_s2 <= 3'd0;
      end_difference_s2 <= {DIFFERENCE_WIDTH{1'b0}};
      end_valid_s3 <= 1'b0;
      end_queue_s3 <= 3'd0;
      end_correction_s3 <= {CORRECTION_WIDTH{1'b0}};
    end else begin
      end_valid_s1 <= end_valid && end_ready;
      if (end_valid && end_ready) begin
        end_queue_s1   <= end_handle[6:4];
        end_cycles_s1  <= end_cycles;
        end_results_s1 <= (end_status == TF_STATUS_OK) || (end_status == TF_STATUS_CRC_FAIL);
      end

      // A job that ends without results reports 0 cycles however long it ran,
      // so its charge stands uncorrected.
      end_valid_s2 <= end_valid_s1 && estimate_read[CHARGE_WIDTH] && end_results_s1;
      if (end_valid_s1) begin
        end_queue_s2 <= end_queue_s1;
        end_difference_s2 <= $signed(
            {{(DIFFERENCE_WIDTH - CHARGE_WIDTH) {1'b0}}, estimate_read[CHARGE_WIDTH-1:0]}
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

  // Refill of weight x quantum x 2^s, with the smallest shift s that lifts one
  // of the queues above zero. It takes four stages, so refill_busy holds off
  // the round-robin choice meanwhile.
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

  wire refill_start = !refill_busy && refill_request;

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
        refill_step = {16'd0, quantum[PRODUCT_WIDTH*refill_queue+:PRODUCT_WIDTH]} <<
            refill_shift_index;
        if (refill_mask[refill_queue] && refill_step > {15'd0, refill_need[25*refill_queue+:25]}) begin
          refill_any[refill_shift_index] = 1'b1;
        end
      end
      refill_scaled = {16'd0, quantum[PRODUCT_WIDTH*refill_queue+:PRODUCT_WIDTH]} <<
          refill_shift_s3;
      refill_amount[REFILL_WIDTH*refill_queue+:REFILL_WIDTH] =
          (|refill_scaled[39:REFILL_WIDTH-1]) ? {1'b0, {(REFILL_WIDTH - 1) {1'b1}}} :
          refill_scaled[REFILL_WIDTH-1:0];
    end
    // no shift suffices, take the largest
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
        refill_mask <= refill_queues;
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

  // deficits, counts and holds
  reg signed [SUM_WIDTH-1:0] deficit_sum;
  reg [QUEUES*DEFICIT_WIDTH-1:0] deficit_next;
  reg [QUEUES*5-1:0] inflight_next;

  always @(*) begin
    for (deficit_queue = 0; deficit_queue < QUEUES; deficit_queue = deficit_queue + 1) begin
      deficit_sum = {
        {(SUM_WIDTH - DEFICIT_WIDTH) {sch_deficit[deficit_queue][DEFICIT_WIDTH-1]}},
        sch_deficit[deficit_queue]
      };
      if (charge_valid && charge_charged && charge_handle[6:4] == deficit_queue[2:0]) begin
        deficit_sum = deficit_sum - $signed({{(SUM_WIDTH - CHARGE_WIDTH) {1'b0}}, charge_amount});
      end
      if (end_valid_s3 && end_queue_s3 == deficit_queue[2:0]) begin
        deficit_sum = deficit_sum + $signed({{(SUM_WIDTH - CORRECTION_WIDTH) {
            end_correction_s3[CORRECTION_WIDTH-1]}}, end_correction_s3});
      end
      if (refund_valid && refund_queue == deficit_queue[2:0]) begin
        deficit_sum = deficit_sum + $signed({{(SUM_WIDTH - CHARGE_WIDTH) {1'b0}}, refund_amount});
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
      if (!head_valid[deficit_queue] && !held[deficit_queue] && !pending[deficit_queue] &&
          deficit_sum > 0) begin
        deficit_sum = {SUM_WIDTH{1'b0}};
      end
      deficit_next[DEFICIT_WIDTH*deficit_queue+:DEFICIT_WIDTH] = deficit_sum[DEFICIT_WIDTH-1:0];

      inflight_next[5*deficit_queue+:5] = sch_inflight[deficit_queue] +
          {4'd0, decide_valid && decide_queue == deficit_queue[2:0]} -
          {4'd0, drop_valid && drop_queue == deficit_queue[2:0]} -
          {4'd0, preempt_valid && preempt_queue == deficit_queue[2:0]} -
          {4'd0, end_valid_s1 && end_queue_s1 == deficit_queue[2:0]};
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
        end else if (held[state_queue]) begin
          sch_hold[state_queue] <= sch_hold[state_queue] - 2'd1;
        end
      end
    end
  end

endmodule
