// Proof wrapper of M018. The refill of every queue is the same logic, so two
// queues and 4-bit charges stand for the eight queues and 19-bit charges of
// tf_sch, and the estimate RAM shrinks with the charge width.
module tf_mutant_proof #(
    parameter QUEUES = 2,
    parameter CHARGE_WIDTH = 4
) (
    input                     clk,
    input                     rst_n,
    input  [      QUEUES-1:0] head_valid,
    input  [    QUEUES*4-1:0] cap,
    input  [   QUEUES*24-1:0] quantum,
    input  [            15:0] qm_correction_clamp,
    input  [      QUEUES-1:0] pending,
    input                     decide_valid,
    input  [             2:0] decide_queue,
    input                     drop_valid,
    input  [             2:0] drop_queue,
    input                     preempt_valid,
    input  [             2:0] preempt_queue,
    input  [      QUEUES-1:0] hold_start,
    input                     charge_valid,
    input                     charge_charged,
    input  [             6:0] charge_handle,
    input  [CHARGE_WIDTH-1:0] charge_amount,
    input                     refund_valid,
    input  [             2:0] refund_queue,
    input  [CHARGE_WIDTH-1:0] refund_amount,
    input                     end_valid,
    input                     end_ready,
    input  [             6:0] end_handle,
    input  [             3:0] end_status,
    input  [            31:0] end_cycles,
    input                     refill_request,
    input  [      QUEUES-1:0] refill_queues,
    output                    refill_busy,
    output [      QUEUES-1:0] deficit_positive,
    output [      QUEUES-1:0] under_cap,
    output [      QUEUES-1:0] held,
    output [   QUEUES*24-1:0] deficit_flat,
    output [    QUEUES*5-1:0] inflight_flat
);
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  tf_sch_deficit #(
      .QUEUES      (QUEUES),
      .CHARGE_WIDTH(CHARGE_WIDTH)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n & started),
      .head_valid         (head_valid),
      .cap                (cap),
      .quantum            (quantum),
      .qm_correction_clamp(qm_correction_clamp),
      .pending            (pending),
      .decide_valid       (decide_valid),
      .decide_queue       (decide_queue),
      .drop_valid         (drop_valid),
      .drop_queue         (drop_queue),
      .preempt_valid      (preempt_valid),
      .preempt_queue      (preempt_queue),
      .hold_start         (hold_start),
      .charge_valid       (charge_valid),
      .charge_charged     (charge_charged),
      .charge_handle      (charge_handle),
      .charge_amount      (charge_amount),
      .refund_valid       (refund_valid),
      .refund_queue       (refund_queue),
      .refund_amount      (refund_amount),
      .end_valid          (end_valid),
      .end_ready          (end_ready),
      .end_handle         (end_handle),
      .end_status         (end_status),
      .end_cycles         (end_cycles),
      .refill_request     (refill_request),
      .refill_queues      (refill_queues),
      .refill_busy        (refill_busy),
      .deficit_positive   (deficit_positive),
      .under_cap          (under_cap),
      .held               (held),
      .deficit_flat       (deficit_flat),
      .inflight_flat      (inflight_flat)
  );
endmodule
