// Request intake of one client, shared by the read and write engines. The
// request waits in a two-entry FIFO until tf_dma_check picks it, which it
// may only do while the client's order and checked FIFOs have room for every
// request still in the check pipeline. Accepted requests are queued again
// for tf_dma_split, which hands out one burst at a time.
module tf_dma_intake #(
    parameter ORDER_DEPTH = 4,
    parameter ORDER_COUNT_WIDTH = 3
) (
    input clk,
    input rst_n,
    input dma_run,

    // client request, the address taken as whole beats
    input         req_valid,
    output        req_ready,
    input  [ 2:0] req_queue,
    input         req_region,
    input  [34:0] req_addr,
    input  [11:0] req_beats,

    // region check
    output                         check_request,
    input                          check_take,
    output [                  2:0] check_queue,
    output                         check_region,
    output [                 34:0] check_addr,
    output [                 11:0] check_beats,
    input  [                  1:0] check_inflight,
    input  [ORDER_COUNT_WIDTH-1:0] order_count,

    // check result of this client
    input        result_valid,
    input        result_ok,
    input [ 2:0] result_queue,
    input [34:0] result_addr,
    input [11:0] result_beats,

    // bursts
    output        burst_valid,
    output [34:0] burst_addr,
    output [ 4:0] burst_length,
    output        burst_last,
    output [ 2:0] burst_queue,
    input         burst_take
);

  `include "tf_defs.vh"

  // unused FIFO outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  localparam BEAT_ADDR_WIDTH = TF_AXI_ADDR_WIDTH - 5;
  localparam REQUEST_WIDTH = TF_QUEUE_WIDTH + 1 + BEAT_ADDR_WIDTH + TF_DMA_LEN_WIDTH;
  localparam CHECKED_WIDTH = TF_QUEUE_WIDTH + BEAT_ADDR_WIDTH + TF_DMA_LEN_WIDTH;
  localparam CHECKED_DEPTH = 2;

  // requests
  wire request_in_ready;
  wire request_valid;

  tf_fifo #(
      .WIDTH(REQUEST_WIDTH),
      .DEPTH(2)
  ) u_request (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (req_valid && dma_run),
      .in_ready (request_in_ready),
      .in_data  ({req_queue, req_region, req_addr, req_beats}),
      .out_valid(request_valid),
      .out_ready(check_take),
      .out_data ({check_queue, check_region, check_addr, check_beats}),
      .count    ()
  );

  assign req_ready = request_in_ready && dma_run;

  // credit for the check pipeline
  wire [1:0] checked_count;

  assign check_request = request_valid &&
      ({1'b0, order_count} + {2'b00, check_inflight} < ORDER_DEPTH) &&
      ({1'b0, checked_count} + {1'b0, check_inflight} < CHECKED_DEPTH);

  // checked requests
  wire                        checked_valid;
  wire                        checked_take;
  wire [  TF_QUEUE_WIDTH-1:0] checked_queue;
  wire [ BEAT_ADDR_WIDTH-1:0] checked_addr;
  wire [TF_DMA_LEN_WIDTH-1:0] checked_beats;

  tf_fifo #(
      .WIDTH(CHECKED_WIDTH),
      .DEPTH(CHECKED_DEPTH)
  ) u_checked (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (result_valid && result_ok),
      .in_ready (),
      .in_data  ({result_queue, result_addr, result_beats}),
      .out_valid(checked_valid),
      .out_ready(checked_take),
      .out_data ({checked_queue, checked_addr, checked_beats}),
      .count    (checked_count)
  );

  tf_dma_split u_split (
      .clk          (clk),
      .rst_n        (rst_n),
      .request_valid(checked_valid),
      .request_take (checked_take),
      .request_queue(checked_queue),
      .request_addr (checked_addr),
      .request_beats(checked_beats),
      .burst_valid  (burst_valid),
      .burst_addr   (burst_addr),
      .burst_length (burst_length),
      .burst_last   (burst_last),
      .burst_queue  (burst_queue),
      .burst_take   (burst_take)
  );

endmodule
