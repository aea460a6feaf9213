// HARQ output writes of the load path. Requests are queued ahead of their
// data with their beat count and owning soft buffer, and responses are
// matched to owners in order, so each buffer knows when its writes are
// answered and with which status. A job that stops with requests open pads
// every beat it still owes with a zero-strobe beat.
module tf_rr_harq (
    input clk,
    input rst_n,

    // requests and beats from the fill
    input          request_push,
    input  [ 55:0] request,
    output         request_room,
    input          beat_valid,
    input  [255:0] beat_data,
    input  [ 31:0] beat_strb,
    output         beat_room,
    input          pad_enable,

    // owner accounting
    input             job_start,
    input             fill_buffer,
    output reg [12:0] write_owed,
    output     [ 1:0] buffer_pending,
    output     [ 7:0] buffer_status,

    // DMA client writes
    output         rr_wr_req_valid,
    input          dma_wr_req_ready,
    output [  2:0] rr_wr_req_queue,
    output         rr_wr_req_region,
    output [ 39:0] rr_wr_req_addr,
    output [ 11:0] rr_wr_req_beats,
    output         rr_wr_valid,
    input          dma_wr_ready,
    output [255:0] rr_wr_data,
    output [ 31:0] rr_wr_strb,
    output         rr_wr_last,
    input          dma_wr_resp_valid,
    output         rr_wr_resp_ready,
    input  [  1:0] dma_wr_resp_status
);

  `include "tf_defs.vh"

  localparam WRITE_FIFO_DEPTH = 8;
  localparam WRITE_FIFO_RESERVE = 4;

  reg  [ 3:0] write_pending                 [0:1];
  reg  [ 3:0] write_error                   [0:1];

  // requests, their beat counts and owners
  wire        request_valid;
  wire [55:0] request_head;
  wire        length_valid;
  wire [11:0] length_head;
  wire        owner_valid;
  wire        owner_head;
  wire        request_in_ready;
  wire        length_in_ready;
  wire        write_last_accept;
  wire        write_fifo_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        owner_in_ready;
  wire [ 2:0] request_count;
  wire [ 3:0] length_count;
  wire [ 3:0] owner_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [11:0] request_beats = request[11:0];

  assign request_room = request_in_ready && length_in_ready;

  tf_fifo #(
      .WIDTH(56),
      .DEPTH(4)
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (request_push),
      .in_ready (request_in_ready),
      .in_data  (request),
      .out_valid(request_valid),
      .out_ready(dma_wr_req_ready),
      .out_data (request_head),
      .count    (request_count)
  );

  wire write_request_accept = request_valid && dma_wr_req_ready;

  assign rr_wr_req_valid  = request_valid;
  assign rr_wr_req_queue  = request_head[54:52];
  assign rr_wr_req_region = TF_DMA_REGION_HARQ;
  assign rr_wr_req_addr   = request_head[51:12];
  assign rr_wr_req_beats  = request_head[11:0];

  tf_fifo #(
      .WIDTH(12),
      .DEPTH(8)
  ) u_lengths (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (request_push),
      .in_ready (length_in_ready),
      .in_data  (request_beats),
      .out_valid(length_valid),
      .out_ready(write_last_accept),
      .out_data (length_head),
      .count    (length_count)
  );

  tf_fifo #(
      .WIDTH(1),
      .DEPTH(8)
  ) u_owners (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (write_request_accept),
      .in_ready (owner_in_ready),
      .in_data  (request_head[55]),
      .out_valid(owner_valid),
      .out_ready(dma_wr_resp_valid),
      .out_data (owner_head),
      .count    (owner_count)
  );

  // write data and zero-strobe pads
  wire pad_push = pad_enable && (write_owed != 13'd0) && write_fifo_in_ready;
  wire data_push = beat_valid || pad_push;
  wire data_valid;
  wire [287:0] data_head;
  wire [3:0] data_count;
  reg [11:0] write_beat;

  assign beat_room = (data_count <= WRITE_FIFO_DEPTH - WRITE_FIFO_RESERVE);

  tf_fifo #(
      .WIDTH(288),
      .DEPTH(WRITE_FIFO_DEPTH)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (data_push),
      .in_ready (write_fifo_in_ready),
      .in_data  (beat_valid ? {beat_strb, beat_data} : 288'd0),
      .out_valid(data_valid),
      .out_ready(dma_wr_ready && length_valid),
      .out_data (data_head),
      .count    (data_count)
  );

  wire write_data_accept = data_valid && length_valid && dma_wr_ready;
  assign write_last_accept = write_data_accept && (write_beat == length_head - 12'd1);

  assign rr_wr_valid = data_valid && length_valid;
  assign rr_wr_data = data_head[255:0];
  assign rr_wr_strb = data_head[287:256];
  assign rr_wr_last = (write_beat == length_head - 12'd1);
  assign rr_wr_resp_ready = 1'b1;

  wire [3:0] write_response_status = (dma_wr_resp_status == TF_DMA_STATUS_BUS) ? TF_STATUS_BUS :
      TF_STATUS_HARQ;

  // write accounting
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_beat       <= 12'd0;
      write_owed       <= 13'd0;
      write_pending[0] <= 4'd0;
      write_pending[1] <= 4'd0;
      write_error[0]   <= TF_STATUS_OK;
      write_error[1]   <= TF_STATUS_OK;
    end else begin
      if (write_data_accept) begin
        write_beat <= write_last_accept ? 12'd0 : write_beat + 12'd1;
      end

      write_owed <= write_owed + (request_push ? {1'b0, request_beats} : 13'd0) -
          {12'd0, data_push};

      if (job_start) begin
        write_error[fill_buffer] <= TF_STATUS_OK;
      end
      if (dma_wr_resp_valid && owner_valid && dma_wr_resp_status != TF_DMA_STATUS_OK &&
          write_error[owner_head] == TF_STATUS_OK) begin
        write_error[owner_head] <= write_response_status;
      end

      write_pending[0] <= write_pending[0] + {3'd0, request_push && !request[55]} -
          {3'd0, dma_wr_resp_valid && owner_valid && !owner_head};
      write_pending[1] <= write_pending[1] + {3'd0, request_push && request[55]} -
          {3'd0, dma_wr_resp_valid && owner_valid && owner_head};
    end
  end

  assign buffer_pending = {write_pending[1] != 4'd0, write_pending[0] != 4'd0};
  assign buffer_status  = {write_error[1], write_error[0]};

endmodule
