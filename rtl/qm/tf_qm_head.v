// Checked jobs waiting at the head of each queue. The oldest descriptor of a
// queue is held in flops because the scheduler sees all eight heads at once,
// and the descriptors behind it wait in one register file shared by the queues.
// A pop reads the next descriptor in the same cycle and the head shows it
// straight from the read port, so the head never goes empty between pops. A
// preempted job that comes back sits in its queue's return slot and goes out
// before the FIFO.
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

  // The store ring of a queue wraps on its pointer width, so FIFO_DEPTH must
  // be a power of two.
  localparam COUNT_WIDTH = $clog2(FIFO_DEPTH + 1);
  localparam SLOT_WIDTH = $clog2(FIFO_DEPTH);
  localparam STORE_ADDR_WIDTH = 3 + SLOT_WIDTH;
  localparam [2:0] FIFO_SLOTS = FIFO_DEPTH;
  localparam [SLOT_WIDTH-1:0] SLOT_ONE = 1;

  localparam [1:0] HEAD_EMPTY = 2'd0;
  localparam [1:0] HEAD_FULL = 2'd1;
  localparam [1:0] HEAD_ARRIVING = 2'd2;

  wire [2:0] qm_return_queue = sch_return_job[TF_JOB_HANDLE_LSB+TF_JOB_ENTRY_WIDTH+:3];
  wire [7:0] qm_return_slot_valid;
  wire [7:0] qm_fifo_valid;
  wire [6:0] qm_abort_handle_queue[0:7];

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

  // descriptor store
  wire [7:0] qm_store_request;
  wire [7:0] qm_store_sch_pop;
  wire [SLOT_WIDTH-1:0] qm_store_read_slot[0:7];
  wire [SLOT_WIDTH-1:0] qm_store_write_slot[0:7];
  wire [7:0] qm_store_push;
  wire [511:0] qm_store_read_data;

  // A refill behind a scheduler pop is never deferred, so an open queue
  // always shows its head. Other refills follow aborts and take the lowest
  // queue.
  wire [7:0] qm_store_first = qm_store_request & qm_store_sch_pop;
  wire [               7:0] qm_store_grant = (|qm_store_first) ? qm_store_first :
      qm_store_request & (~qm_store_request + 8'd1);
  reg [2:0] qm_store_read_queue;

  always @(*) begin : p_grant_queue
    integer queue;
    qm_store_read_queue = 3'd0;
    for (queue = 0; queue < 8; queue = queue + 1) begin
      if (qm_store_grant[queue]) begin
        qm_store_read_queue = qm_store_read_queue | queue[2:0];
      end
    end
  end

  wire qm_store_read = |qm_store_request;
  wire [STORE_ADDR_WIDTH-1:0] qm_store_read_address = {
    qm_store_read_queue, qm_store_read_slot[qm_store_read_queue]
  };
  wire [2:0] qm_push_queue = push_handle[6:4];
  wire qm_store_write = |qm_store_push;
  wire [STORE_ADDR_WIDTH-1:0] qm_store_write_address = {
    qm_push_queue, qm_store_write_slot[qm_push_queue]
  };

  tf_ram_1r1w #(
      .WIDTH(TF_DESC_WIDTH),
      .DEPTH(8 * FIFO_DEPTH)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (qm_store_write),
      .write_address(qm_store_write_address),
      .write_data   (push_desc),
      .read_enable  (qm_store_read),
      .read_address (qm_store_read_address),
      .read_data    (qm_store_read_data)
  );

  // state for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          8*2-1:0] qm_head_state_flat;
  wire [8*COUNT_WIDTH-1:0] qm_store_count_flat;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar q;
  generate
    for (q = 0; q < 8; q = q + 1) begin : g_queue
      localparam [2:0] QUEUE = q;

      reg qm_slot_valid;
      reg [JOB_WIDTH-1:0] qm_slot_job;

      reg [1:0] qm_state;
      reg [511:0] qm_head_desc;
      reg [SLOT_WIDTH-1:0] qm_read_slot;
      reg [SLOT_WIDTH-1:0] qm_write_slot;
      reg [COUNT_WIDTH-1:0] qm_store_count;

      wire qm_out_valid;
      wire [TF_JOB_ENTRY_WIDTH-1:0] qm_out_entry;
      wire [COUNT_WIDTH-1:0] qm_count;
      wire qm_in_ready;

      wire qm_have = (qm_state != HEAD_EMPTY);
      wire qm_visible = (qm_slot_valid || (qm_out_valid && qm_have)) && !qm_abort_mask[q];
      wire qm_pop_sch = sch_head_pop[q] && qm_visible;
      wire qm_pop_abort = abort_ready && qm_abort_any && (qm_abort_queue == QUEUE);
      wire qm_pop = qm_pop_sch || qm_pop_abort;
      wire qm_slot_pop = qm_pop && qm_slot_valid;
      wire qm_fifo_pop = qm_pop && !qm_slot_valid;
      wire qm_push = push_valid && (push_handle[6:4] == QUEUE) && qm_in_ready;
      wire qm_return = sch_return_valid && !qm_slot_valid && (qm_return_queue == QUEUE);

      // An abort can pop a job whose descriptor is still in the store, and
      // that word is skipped without a read.
      wire qm_skip = qm_fifo_pop && !qm_have;
      wire qm_head_free = qm_fifo_pop || !qm_have;
      wire [COUNT_WIDTH-1:0] qm_store_left = qm_store_count - {{(COUNT_WIDTH - 1) {1'b0}}, qm_skip};
      wire qm_refill = qm_store_grant[q];
      wire qm_push_head = qm_push && qm_head_free && (qm_store_left == {COUNT_WIDTH{1'b0}});
      wire qm_push_store = qm_push && !qm_push_head;

      assign qm_store_request[q] = qm_head_free && (qm_store_left != {COUNT_WIDTH{1'b0}});
      assign qm_store_sch_pop[q] = qm_pop_sch;
      assign qm_store_read_slot[q] = qm_read_slot + {{(SLOT_WIDTH - 1) {1'b0}}, qm_skip};
      assign qm_store_write_slot[q] = qm_write_slot;
      assign qm_store_push[q] = qm_push_store;

      // handles
      tf_fifo #(
          .WIDTH(TF_JOB_ENTRY_WIDTH),
          .DEPTH(FIFO_DEPTH)
      ) u_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (1'b0),
          .in_valid (qm_push),
          .in_ready (qm_in_ready),
          .in_data  (push_handle[3:0]),
          .out_valid(qm_out_valid),
          .out_ready(qm_fifo_pop),
          .out_data (qm_out_entry),
          .count    (qm_count)
      );

      // head and store ring
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          qm_state       <= HEAD_EMPTY;
          qm_read_slot   <= {SLOT_WIDTH{1'b0}};
          qm_write_slot  <= {SLOT_WIDTH{1'b0}};
          qm_store_count <= {COUNT_WIDTH{1'b0}};
        end else begin
          if (qm_refill) begin
            qm_state <= HEAD_ARRIVING;
          end else if (qm_push_head) begin
            qm_state <= HEAD_FULL;
          end else if (qm_head_free) begin
            qm_state <= HEAD_EMPTY;
          end else begin
            qm_state <= HEAD_FULL;
          end

          qm_read_slot <= qm_store_read_slot[q] + {{(SLOT_WIDTH - 1) {1'b0}}, qm_refill};
          if (qm_push_store) begin
            qm_write_slot <= qm_write_slot + SLOT_ONE;
          end
          qm_store_count <= qm_store_left - {{(COUNT_WIDTH - 1) {1'b0}}, qm_refill} +
              {{(COUNT_WIDTH - 1) {1'b0}}, qm_push_store};
        end
      end

      always @(posedge clk) begin
        if (qm_push_head) begin
          qm_head_desc <= push_desc;
        end else if (qm_state == HEAD_ARRIVING) begin
          qm_head_desc <= qm_store_read_data;
        end
      end

      wire [511:0] qm_head_view = (qm_state == HEAD_ARRIVING) ? qm_store_read_data : qm_head_desc;

      // return slot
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
        qm_settings[225*q+:225], qm_head_view, QUEUE, qm_out_entry
      };
      assign qm_abort_handle_queue[q] = qm_slot_valid ?
          qm_slot_job[TF_JOB_HANDLE_LSB+:TF_JOB_HANDLE_WIDTH] : {QUEUE, qm_out_entry};
      assign head_fifo_free[3*q+:3] = FIFO_SLOTS - {{(3 - COUNT_WIDTH) {1'b0}}, qm_count};
      assign qm_head_state_flat[2*q+:2] = qm_state;
      assign qm_store_count_flat[COUNT_WIDTH*q+:COUNT_WIDTH] = qm_store_count;
    end
  endgenerate

endmodule
