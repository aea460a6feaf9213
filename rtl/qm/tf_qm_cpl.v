// Completion writer. Job ends from tf_out, refused descriptors and aborted
// waiting jobs share one request FIFO. Each request takes its tag and ring
// index from the job table and goes out as a one-beat write to the next slot
// of its queue's completion ring on DMA client 0. CPL_TAIL moves and the job
// table entry is freed only when the write response comes back, in issue
// order. Once an error response marks a ring broken, records of that queue
// whose request has not been taken are dropped without a write.
module tf_qm_cpl (
    input clk,
    input rst_n,

    input        bad_valid,
    output       bad_ready,
    input  [6:0] bad_handle,

    input         end_valid,
    output        end_ready,
    input  [ 6:0] end_handle,
    input  [ 3:0] end_status,
    input  [ 4:0] end_half_iterations,
    input  [31:0] end_cycles,

    input        abort_valid,
    output       abort_ready,
    input  [6:0] abort_handle,

    input        table_write_valid,
    input [ 6:0] table_write_handle,
    input [43:0] table_write_data,

    input [8*35-1:0] qm_cpl_base,
    input [ 8*4-1:0] qm_cpl_size,
    input [     7:0] qm_pointer_clear,
    input [     7:0] qm_queue_reset_done,

    output         qm_wr_req_valid,
    input          dma_wr_req_ready,
    output [  2:0] qm_wr_req_queue,
    output         qm_wr_req_region,
    output [ 39:0] qm_wr_req_addr,
    output [ 11:0] qm_wr_req_beats,
    output         qm_wr_valid,
    input          dma_wr_ready,
    output [255:0] qm_wr_data,
    output [ 31:0] qm_wr_strb,
    output         qm_wr_last,
    input          dma_wr_resp_valid,
    output         qm_wr_resp_ready,
    input  [  1:0] dma_wr_resp_status,

    output [8*12-1:0] cpl_tail,

    output       free_a_valid,
    output [6:0] free_a_handle,
    output       free_b_valid,
    output [6:0] free_b_handle,

    output       cpl_done_valid,
    output [2:0] cpl_done_queue,
    output       cpl_error_valid,
    output [2:0] cpl_error_queue,
    output [1:0] cpl_error_cause
);

  `include "tf_defs.vh"

  localparam REQUEST_WIDTH = 32 + 5 + 4 + 7;
  localparam OUTSTANDING = 8;

  function [11:0] ring_mask;
    input [3:0] size;
    begin
      ring_mask = (size >= 4'd12) ? 12'hFFF : ((12'd1 << size) - 12'd1);
    end
  endfunction

  // request merge, refused descriptors first because they hold the fetch
  wire                     qm_request_ready;
  wire                     qm_request_valid;
  wire [REQUEST_WIDTH-1:0] qm_request_data;
  wire                     qm_request_pop;

  assign bad_ready   = qm_request_ready;
  assign end_ready   = qm_request_ready && !bad_valid;
  assign abort_ready = qm_request_ready && !bad_valid && !end_valid;

  wire [REQUEST_WIDTH-1:0] qm_request_in = bad_valid ?
      {32'd0, 5'd0, TF_STATUS_BAD_DESCRIPTOR, bad_handle} :
      end_valid ? {end_cycles, end_half_iterations, end_status, end_handle} :
      {32'd0, 5'd0, TF_STATUS_ABORTED, abort_handle};

  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] qm_request_count;
  /* verilator lint_on UNUSEDSIGNAL */

  tf_fifo #(
      .WIDTH(REQUEST_WIDTH),
      .DEPTH(2)
  ) u_request_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (bad_valid || end_valid || abort_valid),
      .in_ready (qm_request_ready),
      .in_data  (qm_request_in),
      .out_valid(qm_request_valid),
      .out_ready(qm_request_pop),
      .out_data (qm_request_data),
      .count    (qm_request_count)
  );

  // job table
  wire [43:0] qm_table_data;

  tf_ram_1r1w #(
      .WIDTH(44),
      .DEPTH(128)
  ) u_job_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (table_write_valid),
      .write_address(table_write_handle),
      .write_data   (table_write_data),
      .read_enable  (qm_request_pop),
      .read_address (qm_request_data[6:0]),
      .read_data    (qm_table_data)
  );

  // stage 1, table read
  reg                      qm_s1_valid;
  reg  [REQUEST_WIDTH-1:0] qm_s1_request;
  reg                      qm_s2_valid;

  wire                     qm_s1_move = qm_s1_valid && !qm_s2_valid;
  assign qm_request_pop = qm_request_valid && (!qm_s1_valid || qm_s1_move);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_s1_valid   <= 1'b0;
      qm_s1_request <= {REQUEST_WIDTH{1'b0}};
    end else begin
      if (qm_request_pop) begin
        qm_s1_valid   <= 1'b1;
        qm_s1_request <= qm_request_data;
      end else if (qm_s1_move) begin
        qm_s1_valid <= 1'b0;
      end
    end
  end

  wire [6:0] qm_s1_handle = qm_s1_request[6:0];
  wire [2:0] qm_s1_queue = qm_s1_handle[6:4];

  // per-queue ring state
  reg [11:0] qm_tail[0:7];
  reg [11:0] qm_issue[0:7];
  reg [7:0] qm_phase;
  reg [7:0] qm_broken;

  wire qm_s1_drop = qm_s1_move && qm_broken[qm_s1_queue];
  wire qm_s1_issue = qm_s1_move && !qm_broken[qm_s1_queue];
  wire [11:0] qm_s1_slot = qm_issue[qm_s1_queue];
  wire [34:0] qm_s1_base = qm_cpl_base[35*qm_s1_queue+:35];

  // stage 2, request then beat
  reg qm_s2_req_done;
  reg [6:0] qm_s2_handle;
  reg [39:0] qm_s2_addr;
  reg [255:0] qm_s2_record;

  wire qm_outstanding_ready;
  wire qm_outstanding_valid;
  wire [6:0] qm_outstanding_handle;

  wire [2:0] qm_s2_queue = qm_s2_handle[6:4];
  wire qm_s2_broken = qm_broken[qm_s2_queue];
  wire qm_req_take = qm_wr_req_valid && dma_wr_req_ready;
  wire qm_s2_finish = qm_wr_valid && dma_wr_ready;

  // The request valid of a record can fall without a handshake when its ring
  // breaks, because the record is then dropped. tf_dma keeps nothing of a
  // request before its handshake.
  wire qm_s2_drop = qm_s2_valid && !qm_s2_req_done && qm_s2_broken;

  // The beat waits for its request, which costs no cycle because tf_dma takes
  // no data ahead of the check of its request.
  assign qm_wr_req_valid  = qm_s2_valid && !qm_s2_req_done && !qm_s2_broken && qm_outstanding_ready;
  assign qm_wr_req_queue  = qm_s2_queue;
  assign qm_wr_req_region = TF_DMA_REGION_WINDOW;
  assign qm_wr_req_addr   = qm_s2_addr;
  assign qm_wr_req_beats  = 12'd1;
  assign qm_wr_valid      = qm_s2_valid && qm_s2_req_done;
  assign qm_wr_data       = qm_s2_record;
  assign qm_wr_strb       = {TF_AXI_STRB_WIDTH{1'b1}};
  assign qm_wr_last       = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_s2_valid    <= 1'b0;
      qm_s2_req_done <= 1'b0;
      qm_s2_handle   <= 7'd0;
      qm_s2_addr     <= 40'd0;
      qm_s2_record   <= 256'd0;
    end else begin
      if (qm_s1_issue) begin
        qm_s2_valid <= 1'b1;
        qm_s2_req_done <= 1'b0;
        qm_s2_handle <= qm_s1_handle;
        qm_s2_addr <= {qm_s1_base + {23'd0, qm_s1_slot}, 5'd0};
        qm_s2_record <= {
          128'd0,
          qm_s1_request[47:16],
          20'd0,
          qm_table_data[11:0],
          qm_table_data[43:12],
          qm_phase[qm_s1_queue],
          10'd0,
          qm_s1_request[15:11],
          5'd0,
          qm_s1_queue,
          4'd0,
          qm_s1_request[10:7]
        };
      end else if (qm_s2_finish || qm_s2_drop) begin
        qm_s2_valid <= 1'b0;
      end else if (qm_req_take) begin
        qm_s2_req_done <= 1'b1;
      end
    end
  end

  // writes awaiting their response
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] qm_outstanding_count;
  /* verilator lint_on UNUSEDSIGNAL */

  tf_fifo #(
      .WIDTH(7),
      .DEPTH(OUTSTANDING)
  ) u_outstanding_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (qm_s2_finish),
      .in_ready (qm_outstanding_ready),
      .in_data  (qm_s2_handle),
      .out_valid(qm_outstanding_valid),
      .out_ready(dma_wr_resp_valid),
      .out_data (qm_outstanding_handle),
      .count    (qm_outstanding_count)
  );

  // write responses
  assign qm_wr_resp_ready = 1'b1;

  wire       qm_resp = dma_wr_resp_valid && qm_outstanding_valid;
  wire [2:0] qm_resp_queue = qm_outstanding_handle[6:4];
  wire       qm_resp_ok = (dma_wr_resp_status == TF_DMA_STATUS_OK);

  // stage 1 moves only into an empty stage 2, so the two drops never meet
  assign free_a_valid = qm_s1_drop || qm_s2_drop;
  assign free_a_handle = qm_s2_drop ? qm_s2_handle : qm_s1_handle;
  assign free_b_valid = qm_resp;
  assign free_b_handle = qm_outstanding_handle;

  assign cpl_done_valid = qm_resp && qm_resp_ok && !qm_broken[qm_resp_queue];
  assign cpl_done_queue = qm_resp_queue;
  assign cpl_error_valid = qm_resp && !qm_resp_ok;
  assign cpl_error_queue = qm_resp_queue;
  assign cpl_error_cause = (dma_wr_resp_status == TF_DMA_STATUS_REGION) ?
      TF_QERR_CPL_RING : TF_QERR_BUS;

  // Ring pointers per queue. A slot is counted when its request is taken, so
  // a dropped record uses none. Stage 1 reads the slot only while stage 2 is
  // empty, when every earlier request of the queue has been counted.
  genvar q;
  generate
    for (q = 0; q < 8; q = q + 1) begin : g_queue
      localparam [2:0] QUEUE = q;

      wire [11:0] qm_mask = ring_mask(qm_cpl_size[4*q+:4]);
      wire qm_issue_here = qm_req_take && (qm_s2_queue == QUEUE);
      wire qm_done_here = cpl_done_valid && (qm_resp_queue == QUEUE);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          qm_tail[q]   <= 12'd0;
          qm_issue[q]  <= 12'd0;
          qm_phase[q]  <= 1'b1;
          qm_broken[q] <= 1'b0;
        end else begin
          if (qm_pointer_clear[q]) begin
            qm_tail[q]  <= 12'd0;
            qm_issue[q] <= 12'd0;
            qm_phase[q] <= 1'b1;
          end else begin
            if (qm_done_here) begin
              qm_tail[q] <= (qm_tail[q] + 12'd1) & qm_mask;
            end
            if (qm_issue_here) begin
              qm_issue[q] <= (qm_issue[q] + 12'd1) & qm_mask;
              if (qm_issue[q] == qm_mask) begin
                qm_phase[q] <= !qm_phase[q];
              end
            end
          end

          if (qm_queue_reset_done[q]) begin
            qm_broken[q] <= 1'b0;
          end else if (cpl_error_valid && qm_resp_queue == QUEUE) begin
            qm_broken[q] <= 1'b1;
          end
        end
      end

      assign cpl_tail[12*q+:12] = qm_tail[q];
    end
  endgenerate

endmodule
