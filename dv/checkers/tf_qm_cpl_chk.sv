// Ownership and ring order rules for tf_qm_cpl, as in dv/formal/cpl
module tf_qm_cpl_chk (
    input clk,
    input rst_n,

    input       bad_valid,
    input       bad_ready,
    input [6:0] bad_handle,
    input       end_valid,
    input       end_ready,
    input [6:0] end_handle,
    input       abort_valid,
    input       abort_ready,
    input [6:0] abort_handle,

    input [8*35-1:0] qm_cpl_base,
    input [ 8*4-1:0] qm_cpl_size,
    input [     7:0] qm_pointer_clear,
    input [     7:0] qm_queue_reset_done,

    input        qm_wr_req_valid,
    input        dma_wr_req_ready,
    input [ 2:0] qm_wr_req_queue,
    input [39:0] qm_wr_req_addr,
    input        qm_wr_valid,
    input        dma_wr_ready,
    input        dma_wr_resp_valid,
    input [ 1:0] dma_wr_resp_status,

    input [8*12-1:0] cpl_tail,
    input            free_a_valid,
    input [     6:0] free_a_handle,
    input            free_b_valid,
    input [     6:0] free_b_handle,

    input [1:0] request_count,
    input       s1_valid,
    input       s2_valid,
    input [3:0] outstanding_count,

    input        table_write_valid,
    input [ 6:0] table_write_handle,
    input [43:0] table_write_data,
    input        table_read,
    input [ 6:0] table_read_handle,
    input [ 3:0] table_read_status,
    input [43:0] table_read_data
);

  // every completion status, refused descriptors and aborts included
  covergroup status_cg with function sample (logic [3:0] status);
    status_cp: coverpoint status {
      bins ok = {4'd0};
      bins crc_fail = {4'd1};
      bins bad_descriptor = {4'd2};
      bins table_error = {4'd3};
      bins window = {4'd4};
      bins harq = {4'd5};
      bins bus = {4'd6};
      bins aborted = {4'd7};
    }
  endgroup

  status_cg status_cover = new;

  always @(posedge clk) begin
    if (rst_n && table_read) status_cover.sample(table_read_status);
  end

  function automatic logic [11:0] ring_mask(input logic [3:0] size);
    return (size >= 4'd12) ? 12'hFFF : ((12'd1 << size) - 12'd1);
  endfunction

  // handles owned from request to free
  wire take = (bad_valid && bad_ready) || (end_valid && end_ready) ||
      (abort_valid && abort_ready);
  wire [6:0] take_handle = bad_valid ? bad_handle : end_valid ? end_handle : abort_handle;

  logic [127:0] owned;
  int unsigned owned_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned <= '0;
      owned_count <= 0;
    end else begin
      if (take) owned[take_handle] <= 1'b1;
      if (free_a_valid) owned[free_a_handle] <= 1'b0;
      if (free_b_valid) owned[free_b_handle] <= 1'b0;
      owned_count <= owned_count + 32'(take) - 32'(free_a_valid) - 32'(free_b_valid);
    end
  end

  a_free_a_owned :
  assert property (@(posedge clk) disable iff (!rst_n) free_a_valid |-> owned[free_a_handle])
  else $error("tf_qm_cpl freed handle %0h that it does not own", free_a_handle);

  a_free_b_owned :
  assert property (@(posedge clk) disable iff (!rst_n) free_b_valid |-> owned[free_b_handle])
  else $error("tf_qm_cpl freed handle %0h that it does not own", free_b_handle);

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_a_valid && free_b_valid |-> free_a_handle != free_b_handle)
  else $error("tf_qm_cpl freed handle %0h twice in one cycle", free_a_handle);

  a_take_unowned :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !owned[take_handle])
  else $error("tf_qm_cpl took a request for handle %0h that it already owns", take_handle);

  // nothing lost: every owned handle is in a FIFO or a stage
  a_owned_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      owned_count == 32'(request_count) + 32'(s1_valid) + 32'(s2_valid) + 32'(outstanding_count))
  else $error("tf_qm_cpl owns %0d handles and holds %0d", owned_count,
              32'(request_count) + 32'(s1_valid) + 32'(s2_valid) + 32'(outstanding_count));

  // The job table reads back what the fetch wrote with table_write_valid.
  // The equivalence proof of tf_qm_fetch relies on this, because it ignores
  // table_write_handle while table_write_valid is low.
  logic [43:0] table_shadow[128];
  logic [127:0] table_written;
  logic table_check;
  logic [43:0] table_expected;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_written <= '0;
      table_check   <= 1'b0;
    end else begin
      if (table_write_valid) begin
        table_shadow[table_write_handle]  <= table_write_data;
        table_written[table_write_handle] <= 1'b1;
      end
      table_check <= table_read && table_written[table_read_handle] &&
          !(table_write_valid && table_write_handle == table_read_handle);
      table_expected <= table_shadow[table_read_handle];
    end
  end

  a_table_reads_written :
  assert property (@(posedge clk) disable iff (!rst_n) table_check |-> table_read_data == table_expected)
  else $error("tf_qm_cpl job table gave %h, the fetch wrote %h", table_read_data, table_expected);

  // Writes in issue order. A write is issued when both its request and its
  // data beat are taken, and the responses come back in that order.
  logic req_done;
  logic data_done;
  logic [2:0] req_queue_held;
  logic [2:0] open_queue[$];
  wire req_take = qm_wr_req_valid && dma_wr_req_ready;
  wire data_take = qm_wr_valid && dma_wr_ready;
  wire write_issued = (req_done || req_take) && (data_done || data_take);
  wire [2:0] write_queue = req_done ? req_queue_held : qm_wr_req_queue;
  wire resp_take = dma_wr_resp_valid && open_queue.size() != 0;
  wire [2:0] resp_queue = (open_queue.size() != 0) ? open_queue[0] : 3'd0;
  wire resp_ok = dma_wr_resp_status == 2'd0;

  // Ring slots and tail per queue. A pointer clear with writes of the queue
  // still open leaves the queue unchecked until a clear finds it idle.
  logic [11:0] next_slot[8];
  logic [11:0] acked[8];
  logic [7:0] broken;
  logic [7:0] unchecked;
  logic [7:0] queue_busy;

  always_comb begin
    queue_busy = '0;
    for (int handle = 0; handle < 128; handle++) begin
      if (owned[handle]) queue_busy[handle/16] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_done <= 1'b0;
      data_done <= 1'b0;
      open_queue.delete();
      broken <= '0;
      unchecked <= '0;
      for (int queue = 0; queue < 8; queue++) begin
        next_slot[queue] <= '0;
        acked[queue] <= '0;
      end
    end else begin
      if (write_issued) begin
        req_done <= 1'b0;
        data_done <= 1'b0;
      end else begin
        if (req_take) begin
          req_done <= 1'b1;
          req_queue_held <= qm_wr_req_queue;
        end
        if (data_take) data_done <= 1'b1;
      end
      if (resp_take) void'(open_queue.pop_front());
      if (write_issued) open_queue.push_back(write_queue);

      for (int queue = 0; queue < 8; queue++) begin
        if (qm_pointer_clear[queue]) begin
          next_slot[queue] <= '0;
          acked[queue] <= '0;
          unchecked[queue] <= queue_busy[queue];
        end else begin
          if (req_take && qm_wr_req_queue == 3'(queue)) begin
            next_slot[queue] <= (next_slot[queue] + 12'd1) & ring_mask(qm_cpl_size[4*queue+:4]);
          end
          if (resp_take && resp_ok && !broken[queue] && resp_queue == 3'(queue)) begin
            acked[queue] <= (acked[queue] + 12'd1) & ring_mask(qm_cpl_size[4*queue+:4]);
          end
        end
        if (qm_queue_reset_done[queue]) begin
          broken[queue] <= 1'b0;
        end else if (resp_take && !resp_ok && resp_queue == 3'(queue)) begin
          broken[queue] <= 1'b1;
        end
      end
    end
  end

  a_ring_slot_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      qm_wr_req_valid && !unchecked[qm_wr_req_queue] |->
      qm_wr_req_addr == {qm_cpl_base[35*qm_wr_req_queue+:35] +
      {23'd0, next_slot[qm_wr_req_queue]}, 5'd0})
  else $error("tf_qm_cpl completion of queue %0d at %0h, the next slot is %0d", qm_wr_req_queue,
              qm_wr_req_addr, next_slot[qm_wr_req_queue]);

  a_no_write_when_broken :
  assert property (@(posedge clk) disable iff (!rst_n) qm_wr_req_valid |-> !broken[qm_wr_req_queue])
  else $error("tf_qm_cpl completion request of queue %0d after its ring was marked broken",
              qm_wr_req_queue);

  a_response_to_oldest_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_wr_resp_valid |-> open_queue.size() != 0 && free_b_valid && free_b_handle[6:4] == resp_queue)
  else $error("tf_qm_cpl response freed a handle of queue %0d, the oldest write is of queue %0d",
              free_b_handle[6:4], resp_queue);

  genvar queue;
  generate
    for (queue = 0; queue < 8; queue = queue + 1) begin : g_tail
      a_tail_covers_answered_slots :
      assert property (@(posedge clk) disable iff (!rst_n)
          !unchecked[queue] |-> cpl_tail[12*queue+:12] == acked[queue])
      else $error("tf_qm_cpl tail of queue %0d at %0d, %0d slots answered OK", queue,
                  $sampled(cpl_tail[12*queue+:12]), $sampled(acked[queue]));
    end
  endgenerate

endmodule

bind tf_qm_cpl tf_qm_cpl_chk u_tf_qm_cpl_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .bad_valid          (bad_valid),
    .bad_ready          (bad_ready),
    .bad_handle         (bad_handle),
    .end_valid          (end_valid),
    .end_ready          (end_ready),
    .end_handle         (end_handle),
    .abort_valid        (abort_valid),
    .abort_ready        (abort_ready),
    .abort_handle       (abort_handle),
    .qm_cpl_base        (qm_cpl_base),
    .qm_cpl_size        (qm_cpl_size),
    .qm_pointer_clear   (qm_pointer_clear),
    .qm_queue_reset_done(qm_queue_reset_done),
    .qm_wr_req_valid    (qm_wr_req_valid),
    .dma_wr_req_ready   (dma_wr_req_ready),
    .qm_wr_req_queue    (qm_wr_req_queue),
    .qm_wr_req_addr     (qm_wr_req_addr),
    .qm_wr_valid        (qm_wr_valid),
    .dma_wr_ready       (dma_wr_ready),
    .dma_wr_resp_valid  (dma_wr_resp_valid),
    .dma_wr_resp_status (dma_wr_resp_status),
    .cpl_tail           (cpl_tail),
    .free_a_valid       (free_a_valid),
    .free_a_handle      (free_a_handle),
    .free_b_valid       (free_b_valid),
    .free_b_handle      (free_b_handle),
    .request_count      (qm_request_count),
    .s1_valid           (qm_s1_valid),
    .s2_valid           (qm_s2_valid),
    .outstanding_count  (qm_outstanding_count),
    .table_write_valid  (table_write_valid),
    .table_write_handle (table_write_handle),
    .table_write_data   (table_write_data),
    .table_read         (qm_request_pop),
    .table_read_handle  (qm_request_data[6:0]),
    .table_read_status  (qm_request_data[10:7]),
    .table_read_data    (qm_table_data)
);
