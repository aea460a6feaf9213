// Read engine of tf_dma. Requests are checked against their queue's region,
// split into bursts per client, and granted onto AR when the client's read
// buffer has room for the whole burst and fewer than 16 bursts are out. R
// beats are registered once and written into the buffer of their ID, so
// RREADY never drops after reset.
module tf_dma_read #(
    parameter CLIENTS = 9,
    parameter [CLIENTS*9-1:0] BUFFER_DEPTH = {
      9'd128, 9'd32, 9'd32, 9'd32, 9'd32, 9'd32, 9'd32, 9'd128, 9'd32
    }
) (
    input clk,
    input rst_n,
    input dma_run,

    // clients, addresses taken as whole beats
    input  [    CLIENTS-1:0] rd_req_valid,
    output [    CLIENTS-1:0] rd_req_ready,
    input  [  CLIENTS*3-1:0] rd_req_queue,
    input  [    CLIENTS-1:0] rd_req_region,
    /* verilator lint_off UNUSEDSIGNAL */
    input  [ CLIENTS*40-1:0] rd_req_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [ CLIENTS*12-1:0] rd_req_beats,
    output [    CLIENTS-1:0] rd_valid,
    input  [    CLIENTS-1:0] rd_ready,
    output [CLIENTS*256-1:0] rd_data,
    output [    CLIENTS-1:0] rd_last,
    output [  CLIENTS*2-1:0] rd_status,
    output [  CLIENTS*3-1:0] rd_answer_queue,

    // queue regions
    input [8*40-1:0] qm_window_base,
    input [8*40-1:0] qm_window_limit,
    input [8*40-1:0] qm_harq_base,
    input [8*40-1:0] qm_harq_limit,

    // AXI4 read channels
    output         m_axi_arvalid,
    input          m_axi_arready,
    output [  3:0] m_axi_arid,
    output [ 39:0] m_axi_araddr,
    output [  7:0] m_axi_arlen,
    output [  2:0] m_axi_aruser,
    input          m_axi_rvalid,
    output         m_axi_rready,
    input  [  3:0] m_axi_rid,
    input  [255:0] m_axi_rdata,
    // EXOKAY is never asked for, so RRESP[0] is not looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input  [  1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input          m_axi_rlast
);

  `include "tf_defs.vh"

  // unused FIFO outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  localparam BEAT_ADDR_WIDTH = TF_AXI_ADDR_WIDTH - 5;
  localparam AR_WIDTH = TF_DMA_CLIENT_WIDTH + BEAT_ADDR_WIDTH + 4 + TF_QUEUE_WIDTH;
  localparam ORDER_DEPTH = 4;
  localparam ORDER_COUNT_WIDTH = 3;
  localparam OUTSTANDING_WIDTH = 5;
  localparam [OUTSTANDING_WIDTH-1:0] OUTSTANDING_MAX = 16;
  localparam [OUTSTANDING_WIDTH-1:0] OUTSTANDING_ONE = 1;
  localparam COUNT_WIDTH = 9;
  localparam [TF_DMA_CLIENT_WIDTH:0] CLIENT_COUNT = CLIENTS;

  // region check
  wire [                CLIENTS-1:0] read_check_request;
  wire [                CLIENTS-1:0] read_check_take;
  wire [              CLIENTS*3-1:0] read_request_queue;
  wire [                CLIENTS-1:0] read_request_region;
  wire [CLIENTS*BEAT_ADDR_WIDTH-1:0] read_request_addr;
  wire [             CLIENTS*12-1:0] read_request_beats;
  wire [              CLIENTS*2-1:0] read_check_inflight;
  wire                               read_result_valid;
  wire [    TF_DMA_CLIENT_WIDTH-1:0] read_result_client;
  wire                               read_result_ok;
  wire [         TF_QUEUE_WIDTH-1:0] read_result_queue;
  wire [        BEAT_ADDR_WIDTH-1:0] read_result_addr;
  wire [       TF_DMA_LEN_WIDTH-1:0] read_result_beats;

  tf_dma_check #(
      .CLIENTS(CLIENTS)
  ) u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .check_request  (read_check_request),
      .check_take     (read_check_take),
      .request_queue  (read_request_queue),
      .request_region (read_request_region),
      .request_addr   (read_request_addr),
      .request_beats  (read_request_beats),
      .check_inflight (read_check_inflight),
      .qm_window_base (qm_window_base),
      .qm_window_limit(qm_window_limit),
      .qm_harq_base   (qm_harq_base),
      .qm_harq_limit  (qm_harq_limit),
      .result_valid   (read_result_valid),
      .result_client  (read_result_client),
      .result_ok      (read_result_ok),
      .result_queue   (read_result_queue),
      .result_addr    (read_result_addr),
      .result_beats   (read_result_beats)
  );

  // AR grant
  wire [            CLIENTS-1:0] read_burst_valid;
  wire [         CLIENTS*35-1:0] read_burst_addr;
  wire [          CLIENTS*5-1:0] read_burst_length;
  wire [          CLIENTS*3-1:0] read_burst_queue;
  wire [            CLIENTS-1:0] read_burst_eligible;
  wire [            CLIENTS-1:0] read_grant;
  wire [TF_DMA_CLIENT_WIDTH-1:0] read_grant_client;
  wire                           read_grant_valid;
  wire                           read_ar_ready;
  reg  [  OUTSTANDING_WIDTH-1:0] read_outstanding;
  wire                           read_room;
  wire                           read_issue;

  assign read_room  = dma_run && read_ar_ready && (read_outstanding < OUTSTANDING_MAX);
  assign read_issue = read_room && read_grant_valid;

  tf_dma_arb #(
      .REQUESTERS    (CLIENTS),
      .INDEX_WIDTH   (TF_DMA_CLIENT_WIDTH),
      .PRIORITY_INDEX(TF_DMA_CLIENT_LOAD)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (read_burst_eligible),
      .advance    (read_issue),
      .grant      (read_grant),
      .grant_index(read_grant_client),
      .grant_valid(read_grant_valid)
  );

  tf_fifo #(
      .WIDTH(AR_WIDTH),
      .DEPTH(2)
  ) u_ar (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(read_issue),
      .in_ready(read_ar_ready),
      .in_data({
        read_grant_client,
        read_burst_addr[BEAT_ADDR_WIDTH*read_grant_client+:BEAT_ADDR_WIDTH],
        read_burst_length[5*read_grant_client+:4] - 4'd1,
        read_burst_queue[TF_QUEUE_WIDTH*read_grant_client+:TF_QUEUE_WIDTH]
      }),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data({m_axi_arid, m_axi_araddr[39:5], m_axi_arlen[3:0], m_axi_aruser}),
      .count()
  );

  assign m_axi_araddr[4:0] = 5'd0;
  assign m_axi_arlen[7:4]  = 4'd0;

  // R intake, unknown IDs dropped
  wire                           read_id_known = ({1'b0, m_axi_rid} < CLIENT_COUNT);
  reg                            read_beat_valid_s1;
  reg                            read_beat_end_s1;
  reg  [TF_DMA_CLIENT_WIDTH-1:0] read_beat_client_s1;
  reg  [  TF_AXI_DATA_WIDTH-1:0] read_beat_data_s1;
  reg                            read_beat_error_s1;

  assign m_axi_rready = dma_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_beat_valid_s1 <= 1'b0;
      read_beat_end_s1   <= 1'b0;
    end else begin
      read_beat_valid_s1 <= m_axi_rvalid && dma_run && read_id_known;
      read_beat_end_s1   <= m_axi_rvalid && dma_run && read_id_known && m_axi_rlast;
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid) begin
      read_beat_client_s1 <= m_axi_rid[TF_DMA_CLIENT_WIDTH-1:0];
      read_beat_data_s1   <= m_axi_rdata;
      read_beat_error_s1  <= m_axi_rresp[1];
    end
  end

  // bursts out on AR
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_outstanding <= {OUTSTANDING_WIDTH{1'b0}};
    end else begin
      read_outstanding <= read_outstanding + (read_issue ? OUTSTANDING_ONE : {OUTSTANDING_WIDTH{1'b0}}) -
          (read_beat_end_s1 ? OUTSTANDING_ONE : {OUTSTANDING_WIDTH{1'b0}});
    end
  end

  // clients
  wire [CLIENTS-1:0] read_result_mine;

  genvar client;
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_client
      localparam integer DEPTH = {23'd0, BUFFER_DEPTH[9*client+:9]};
      localparam FREE_WIDTH = $clog2(DEPTH + 1);
      localparam [TF_DMA_CLIENT_WIDTH-1:0] CLIENT_INDEX = client;

      wire [ORDER_COUNT_WIDTH-1:0] order_count;
      wire [       FREE_WIDTH-1:0] buffer_free;
      wire [      COUNT_WIDTH-1:0] free_extended;

      tf_dma_intake #(
          .ORDER_DEPTH      (ORDER_DEPTH),
          .ORDER_COUNT_WIDTH(ORDER_COUNT_WIDTH)
      ) u_intake (
          .clk           (clk),
          .rst_n         (rst_n),
          .dma_run       (dma_run),
          .req_valid     (rd_req_valid[client]),
          .req_ready     (rd_req_ready[client]),
          .req_queue     (rd_req_queue[3*client+:3]),
          .req_region    (rd_req_region[client]),
          .req_addr      (rd_req_addr[40*client+5+:BEAT_ADDR_WIDTH]),
          .req_beats     (rd_req_beats[12*client+:12]),
          .check_request (read_check_request[client]),
          .check_take    (read_check_take[client]),
          .check_queue   (read_request_queue[3*client+:3]),
          .check_region  (read_request_region[client]),
          .check_addr    (read_request_addr[BEAT_ADDR_WIDTH*client+:BEAT_ADDR_WIDTH]),
          .check_beats   (read_request_beats[12*client+:12]),
          .check_inflight(read_check_inflight[2*client+:2]),
          .order_count   (order_count),
          .result_valid  (read_result_mine[client]),
          .result_ok     (read_result_ok),
          .result_queue  (read_result_queue),
          .result_addr   (read_result_addr),
          .result_beats  (read_result_beats),
          .burst_valid   (read_burst_valid[client]),
          .burst_addr    (read_burst_addr[BEAT_ADDR_WIDTH*client+:BEAT_ADDR_WIDTH]),
          .burst_length  (read_burst_length[5*client+:5]),
          .burst_last    (),
          .burst_queue   (read_burst_queue[3*client+:3]),
          .burst_take    (read_issue && read_grant[client])
      );

      assign free_extended = {{(COUNT_WIDTH - FREE_WIDTH) {1'b0}}, buffer_free};
      assign read_result_mine[client] = read_result_valid && (read_result_client == CLIENT_INDEX);
      assign read_burst_eligible[client] = read_burst_valid[client] &&
          (free_extended >= {{(COUNT_WIDTH - 5) {1'b0}}, read_burst_length[5*client+:5]});

      // buffer and answers
      tf_dma_rbuf #(
          .DEPTH      (DEPTH),
          .ORDER_DEPTH(ORDER_DEPTH)
      ) u_rbuf (
          .clk           (clk),
          .rst_n         (rst_n),
          .order_push    (read_result_mine[client]),
          .order_refused (!read_result_ok),
          .order_beats   (read_result_beats),
          .order_queue   (read_result_queue),
          .order_count   (order_count),
          .reserve       (read_issue && read_grant[client]),
          .reserve_length(read_burst_length[5*client+:5]),
          .buffer_free   (buffer_free),
          .beat_write    (read_beat_valid_s1 && (read_beat_client_s1 == CLIENT_INDEX)),
          .beat_data     (read_beat_data_s1),
          .beat_error    (read_beat_error_s1),
          .rd_valid      (rd_valid[client]),
          .rd_ready      (rd_ready[client]),
          .rd_data       (rd_data[256*client+:256]),
          .rd_last       (rd_last[client]),
          .rd_status     (rd_status[2*client+:2]),
          .rd_queue      (rd_answer_queue[3*client+:3])
      );
    end
  endgenerate

endmodule
