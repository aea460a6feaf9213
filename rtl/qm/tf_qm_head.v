// Checked jobs waiting at the head of each queue. A preempted job that the
// scheduler returns sits in its queue's return slot with its old settings
// and goes out before the FIFO. Queues under reset are hidden from the
// scheduler and their waiting jobs are handed to the completion writer as
// aborted, one per cycle.
module tf_qm_head #(
    parameter FIFO_DEPTH = 4,
    parameter JOB_WIDTH  = 744
) (
    input clk,
    input rst_n,

    input         push_valid,
    input [  6:0] push_handle,
    input [511:0] push_desc,

    input [8*225-1:0] qm_settings,
    input [      7:0] qm_abort_mask,

    output [            7:0] qm_head_valid,
    output [8*JOB_WIDTH-1:0] qm_head_job,
    input  [            7:0] sch_head_pop,

    input                  sch_return_valid,
    output                 sch_return_ready,
    input  [JOB_WIDTH-1:0] sch_return_job,

    output [8*3-1:0] head_fifo_free,

    output       abort_valid,
    output [6:0] abort_handle,
    input        abort_ready
);

  `include "tf_defs.vh"

  localparam FIFO_WIDTH = TF_JOB_ENTRY_WIDTH + TF_DESC_WIDTH;
  localparam COUNT_WIDTH = $clog2(FIFO_DEPTH + 1);
  localparam [2:0] FIFO_SLOTS = FIFO_DEPTH;

  wire [2:0] qm_return_queue = sch_return_job[TF_JOB_HANDLE_LSB+TF_JOB_ENTRY_WIDTH+:3];
  wire [7:0] qm_return_slot_valid;
  wire [7:0] qm_fifo_valid;
  wire [6:0] qm_abort_handle_queue                                                     [0:7];

  assign sch_return_ready = !qm_return_slot_valid[qm_return_queue];

  // abort choice, lowest queue first
  reg [2:0] qm_abort_queue;
  reg       qm_abort_any;

  always @(*) begin : p_abort_pick
    integer queue;
    qm_abort_queue = 3'd0;
    qm_abort_any   = 1'b0;
    for (queue = 7; queue >= 0; queue = queue - 1) begin
      if (qm_abort_mask[queue] && (qm_return_slot_valid[queue] || qm_fifo_valid[queue])) begin
        qm_abort_queue = queue[2:0];
        qm_abort_any   = 1'b1;
      end
    end
  end

  assign abort_valid  = qm_abort_any;
  assign abort_handle = qm_abort_handle_queue[qm_abort_queue];

  genvar q;
  generate
    for (q = 0; q < 8; q = q + 1) begin : g_queue
      localparam [2:0] QUEUE = q;

      reg qm_slot_valid;
      reg [JOB_WIDTH-1:0] qm_slot_job;

      wire qm_out_valid;
      wire [FIFO_WIDTH-1:0] qm_out_data;
      wire [COUNT_WIDTH-1:0] qm_count;
      // fetches are sized to the free slots, so a push always finds room
      /* verilator lint_off UNUSEDSIGNAL */
      wire qm_in_ready_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      wire qm_visible = (qm_slot_valid || qm_out_valid) && !qm_abort_mask[q];
      wire qm_pop_sch = sch_head_pop[q] && qm_visible;
      wire qm_pop_abort = abort_ready && qm_abort_any && (qm_abort_queue == QUEUE);
      wire qm_pop = qm_pop_sch || qm_pop_abort;
      wire qm_slot_pop = qm_pop && qm_slot_valid;
      wire qm_fifo_pop = qm_pop && !qm_slot_valid;
      wire qm_push = push_valid && (push_handle[6:4] == QUEUE);
      wire qm_return = sch_return_valid && !qm_slot_valid && (qm_return_queue == QUEUE);

      tf_fifo #(
          .WIDTH(FIFO_WIDTH),
          .DEPTH(FIFO_DEPTH)
      ) u_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (1'b0),
          .in_valid (qm_push),
          .in_ready (qm_in_ready_unused),
          .in_data  ({push_desc, push_handle[3:0]}),
          .out_valid(qm_out_valid),
          .out_ready(qm_fifo_pop),
          .out_data (qm_out_data),
          .count    (qm_count)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          qm_slot_valid <= 1'b0;
        end else begin
          if (qm_return) begin
            qm_slot_valid <= 1'b1;
          end else if (qm_slot_pop) begin
            qm_slot_valid <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (qm_return) begin
          qm_slot_job <= sch_return_job;
        end
      end

      assign qm_return_slot_valid[q] = qm_slot_valid;
      assign qm_fifo_valid[q] = qm_out_valid;
      assign qm_head_valid[q] = qm_visible;
      assign qm_head_job[JOB_WIDTH*q+:JOB_WIDTH] = qm_slot_valid ? qm_slot_job : {
        qm_settings[225*q+:225],
        qm_out_data[FIFO_WIDTH-1:TF_JOB_ENTRY_WIDTH],
        QUEUE,
        qm_out_data[TF_JOB_ENTRY_WIDTH-1:0]
      };
      assign qm_abort_handle_queue[q] = qm_slot_valid ?
          qm_slot_job[TF_JOB_HANDLE_LSB+:TF_JOB_HANDLE_WIDTH] :
          {QUEUE, qm_out_data[TF_JOB_ENTRY_WIDTH-1:0]};
      assign head_fifo_free[3*q+:3] = FIFO_SLOTS - {{(3 - COUNT_WIDTH) {1'b0}}, qm_count};
    end
  endgenerate

endmodule
