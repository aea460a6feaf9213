// Region check shared by the clients of one direction. The picked request
// has its window or HARQ partition and its end address looked up in one
// stage and compared in the next, and the result leaves registered. The
// check takes one request per cycle.
module tf_dma_check #(
    parameter CLIENTS = 9
) (
    input clk,
    input rst_n,

    // client requests
    input [CLIENTS-1:0] check_request,
    output [CLIENTS-1:0] check_take,
    input [CLIENTS*3-1:0] request_queue,
    input [CLIENTS-1:0] request_region,
    input [CLIENTS*35-1:0] request_addr,
    input [CLIENTS*12-1:0] request_beats,
    output [CLIENTS*2-1:0] check_inflight,

    // queue regions
    input [8*40-1:0] qm_window_base,
    input [8*40-1:0] qm_window_limit,
    input [8*40-1:0] qm_harq_base,
    input [8*40-1:0] qm_harq_limit,

    // result
    output reg        result_valid,
    output reg [ 3:0] result_client,
    output reg        result_ok,
    output reg [ 2:0] result_queue,
    output reg [34:0] result_addr,
    output reg [11:0] result_beats
);

  `include "tf_defs.vh"

  localparam BEAT_ADDR_WIDTH = TF_AXI_ADDR_WIDTH - 5;

  // pick
  wire [TF_DMA_CLIENT_WIDTH-1:0] check_pick;
  wire check_pick_valid;

  tf_dma_arb #(
      .REQUESTERS    (CLIENTS),
      .INDEX_WIDTH   (TF_DMA_CLIENT_WIDTH),
      .PRIORITY_INDEX(TF_DMA_CLIENT_LOAD)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (check_request),
      .advance    (1'b1),
      .grant      (check_take),
      .grant_index(check_pick),
      .grant_valid(check_pick_valid)
  );

  reg                           check_valid_s1;
  reg [TF_DMA_CLIENT_WIDTH-1:0] check_client_s1;
  reg [     TF_QUEUE_WIDTH-1:0] check_queue_s1;
  reg                           check_region_s1;
  reg [    BEAT_ADDR_WIDTH-1:0] check_addr_s1;
  reg [   TF_DMA_LEN_WIDTH-1:0] check_beats_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_s1 <= 1'b0;
    end else begin
      check_valid_s1 <= check_pick_valid;
    end
  end

  always @(posedge clk) begin
    if (check_pick_valid) begin
      check_client_s1 <= check_pick;
      check_queue_s1  <= request_queue[TF_QUEUE_WIDTH*check_pick+:TF_QUEUE_WIDTH];
      check_region_s1 <= request_region[check_pick];
      check_addr_s1   <= request_addr[BEAT_ADDR_WIDTH*check_pick+:BEAT_ADDR_WIDTH];
      check_beats_s1  <= request_beats[TF_DMA_LEN_WIDTH*check_pick+:TF_DMA_LEN_WIDTH];
    end
  end

  // region lookup and end address
  wire [TF_AXI_ADDR_WIDTH-1:0] check_base;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TF_AXI_ADDR_WIDTH-1:0] check_limit;
  /* verilator lint_on UNUSEDSIGNAL */

  assign check_base = (check_region_s1 == TF_DMA_REGION_HARQ) ?
      qm_harq_base[TF_AXI_ADDR_WIDTH*check_queue_s1+:TF_AXI_ADDR_WIDTH] :
      qm_window_base[TF_AXI_ADDR_WIDTH*check_queue_s1+:TF_AXI_ADDR_WIDTH];
  assign check_limit = (check_region_s1 == TF_DMA_REGION_HARQ) ?
      qm_harq_limit[TF_AXI_ADDR_WIDTH*check_queue_s1+:TF_AXI_ADDR_WIDTH] :
      qm_window_limit[TF_AXI_ADDR_WIDTH*check_queue_s1+:TF_AXI_ADDR_WIDTH];

  reg                           check_valid_s2;
  reg [TF_DMA_CLIENT_WIDTH-1:0] check_client_s2;
  reg [     TF_QUEUE_WIDTH-1:0] check_queue_s2;
  reg [    BEAT_ADDR_WIDTH-1:0] check_addr_s2;
  reg [   TF_DMA_LEN_WIDTH-1:0] check_beats_s2;
  reg [  TF_AXI_ADDR_WIDTH-1:0] check_base_s2;
  reg [    BEAT_ADDR_WIDTH-1:0] check_limit_s2;
  reg [      BEAT_ADDR_WIDTH:0] check_end_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_s2 <= 1'b0;
    end else begin
      check_valid_s2 <= check_valid_s1;
    end
  end

  // We keep the end in beats. Every access is whole beats, so the end
  // address is within limit exactly when the end beat is at most
  // limit[39:5], whatever the low bits of limit.
  always @(posedge clk) begin
    if (check_valid_s1) begin
      check_client_s2 <= check_client_s1;
      check_queue_s2 <= check_queue_s1;
      check_addr_s2 <= check_addr_s1;
      check_beats_s2 <= check_beats_s1;
      check_base_s2 <= check_base;
      check_limit_s2 <= check_limit[TF_AXI_ADDR_WIDTH-1:5];
      check_end_s2    <= {1'b0, check_addr_s1} + {{(BEAT_ADDR_WIDTH + 1 - TF_DMA_LEN_WIDTH) {1'b0}}, check_beats_s1};
    end
  end

  // compares
  wire check_base_ok;
  wire check_limit_ok;
  wire check_length_ok;

  assign check_base_ok   = (check_base_s2 <= {check_addr_s2, 5'd0});
  assign check_limit_ok  = (check_end_s2 <= {1'b0, check_limit_s2});
  assign check_length_ok = (check_beats_s2 != {TF_DMA_LEN_WIDTH{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= check_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (check_valid_s2) begin
      result_client <= check_client_s2;
      result_ok     <= check_base_ok & check_limit_ok & check_length_ok;
      result_queue  <= check_queue_s2;
      result_addr   <= check_addr_s2;
      result_beats  <= check_beats_s2;
    end
  end

  // requests in flight per client
  genvar client;
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_inflight
      localparam [TF_DMA_CLIENT_WIDTH-1:0] CLIENT_INDEX = client;
      wire in_s1 = check_valid_s1 && (check_client_s1 == CLIENT_INDEX);
      wire in_s2 = check_valid_s2 && (check_client_s2 == CLIENT_INDEX);
      wire in_s3 = result_valid && (result_client == CLIENT_INDEX);
      assign check_inflight[2*client+:2] = {1'b0, in_s1} + {1'b0, in_s2} + {1'b0, in_s3};
    end
  endgenerate

endmodule
