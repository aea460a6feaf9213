// Write engine of tf_dma. Requests are checked and split as on the read
// side, and a burst is granted onto AW only once all of its beats sit in the
// client's write buffer and fewer than 8 bursts are out. The grant also
// queues the burst for W, which starts it after its AW handshake and streams
// its beats from the buffer, so W never waits for a client.
module tf_dma_write #(
    parameter CLIENTS = 9,
    parameter BUFFER_DEPTH = 32
) (
    input clk,
    input rst_n,
    input dma_run,

    // clients, addresses taken as whole beats
    input [CLIENTS-1:0] wr_req_valid,
    output [CLIENTS-1:0] wr_req_ready,
    input [CLIENTS*3-1:0] wr_req_queue,
    input [CLIENTS-1:0] wr_req_region,
    /* verilator lint_off UNUSEDSIGNAL */
    input [CLIENTS*40-1:0] wr_req_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input [CLIENTS*12-1:0] wr_req_beats,
    input [CLIENTS-1:0] wr_valid,
    output [CLIENTS-1:0] wr_ready,
    input [CLIENTS*256-1:0] wr_data,
    input [CLIENTS*32-1:0] wr_strb,
    output [CLIENTS-1:0] wr_resp_valid,
    input [CLIENTS-1:0] wr_resp_ready,
    output [CLIENTS*2-1:0] wr_resp_status,
    output [CLIENTS*3-1:0] wr_answer_queue,

    // queue regions
    input [8*40-1:0] qm_window_base,
    input [8*40-1:0] qm_window_limit,
    input [8*40-1:0] qm_harq_base,
    input [8*40-1:0] qm_harq_limit,

    // AXI4 write channels
    output         m_axi_awvalid,
    input          m_axi_awready,
    output [  3:0] m_axi_awid,
    output [ 39:0] m_axi_awaddr,
    output [  7:0] m_axi_awlen,
    output [  2:0] m_axi_awuser,
    output         m_axi_wvalid,
    input          m_axi_wready,
    output [255:0] m_axi_wdata,
    output [ 31:0] m_axi_wstrb,
    output         m_axi_wlast,
    input          m_axi_bvalid,
    output         m_axi_bready,
    input  [  3:0] m_axi_bid,
    // EXOKAY is never asked for, so BRESP[0] is not looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input  [  1:0] m_axi_bresp
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "tf_defs.vh"

  // unused FIFO outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  localparam BEAT_ADDR_WIDTH = TF_AXI_ADDR_WIDTH - 5;
  localparam AW_WIDTH = TF_DMA_CLIENT_WIDTH + BEAT_ADDR_WIDTH + 4 + TF_QUEUE_WIDTH;
  localparam BEAT_WIDTH = TF_AXI_DATA_WIDTH + TF_AXI_STRB_WIDTH;
  localparam W_WIDTH = BEAT_WIDTH + 1;
  localparam ORDER_DEPTH = 4;
  localparam ORDER_COUNT_WIDTH = 3;
  localparam [TF_DMA_CLIENT_WIDTH:0] CLIENT_COUNT = CLIENTS;
  localparam OUTSTANDING_WIDTH = 4;
  localparam integer BURSTS_MAX = 8;
  localparam [OUTSTANDING_WIDTH-1:0] OUTSTANDING_MAX = BURSTS_MAX[OUTSTANDING_WIDTH-1:0];
  localparam [OUTSTANDING_WIDTH-1:0] OUTSTANDING_ONE = 1;
  localparam COUNT_WIDTH = $clog2(BUFFER_DEPTH + 1);
  localparam W_DEPTH = 3;
  localparam W_COUNT_WIDTH = 2;

  // region check
  wire [                CLIENTS-1:0] write_check_request;
  wire [                CLIENTS-1:0] write_check_take;
  wire [              CLIENTS*3-1:0] write_request_queue;
  wire [                CLIENTS-1:0] write_request_region;
  wire [CLIENTS*BEAT_ADDR_WIDTH-1:0] write_request_addr;
  wire [             CLIENTS*12-1:0] write_request_beats;
  wire [              CLIENTS*2-1:0] write_check_inflight;
  wire                               write_result_valid;
  wire [    TF_DMA_CLIENT_WIDTH-1:0] write_result_client;
  wire                               write_result_ok;
  wire [         TF_QUEUE_WIDTH-1:0] write_result_queue;
  wire [        BEAT_ADDR_WIDTH-1:0] write_result_addr;
  wire [       TF_DMA_LEN_WIDTH-1:0] write_result_beats;

  tf_dma_check #(
      .CLIENTS(CLIENTS)
  ) u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .check_request  (write_check_request),
      .check_take     (write_check_take),
      .request_queue  (write_request_queue),
      .request_region (write_request_region),
      .request_addr   (write_request_addr),
      .request_beats  (write_request_beats),
      .check_inflight (write_check_inflight),
      .qm_window_base (qm_window_base),
      .qm_window_limit(qm_window_limit),
      .qm_harq_base   (qm_harq_base),
      .qm_harq_limit  (qm_harq_limit),
      .result_valid   (write_result_valid),
      .result_client  (write_result_client),
      .result_ok      (write_result_ok),
      .result_queue   (write_result_queue),
      .result_addr    (write_result_addr),
      .result_beats   (write_result_beats)
  );

  // AW grant
  wire [                CLIENTS-1:0] write_burst_valid;
  wire [CLIENTS*BEAT_ADDR_WIDTH-1:0] write_burst_addr;
  wire [              CLIENTS*5-1:0] write_burst_length;
  wire [                CLIENTS-1:0] write_burst_last;
  wire [              CLIENTS*3-1:0] write_burst_queue;
  wire [                CLIENTS-1:0] write_burst_eligible;
  wire [                CLIENTS-1:0] write_grant;
  wire [    TF_DMA_CLIENT_WIDTH-1:0] write_grant_client;
  wire [                        3:0] write_grant_last_beat;
  wire                               write_grant_valid;
  wire                               write_aw_ready;
  wire                               write_order_ready;
  reg  [      OUTSTANDING_WIDTH-1:0] write_outstanding;
  wire                               write_room;
  wire                               write_issue;

  assign write_room = dma_run && write_aw_ready && write_order_ready &&
      (write_outstanding < OUTSTANDING_MAX);
  assign write_issue = write_room && write_grant_valid;
  assign write_grant_last_beat = write_burst_length[5*write_grant_client+:4] - 4'd1;

  tf_dma_arb #(
      .REQUESTERS    (CLIENTS),
      .INDEX_WIDTH   (TF_DMA_CLIENT_WIDTH),
      .PRIORITY_INDEX(TF_DMA_CLIENT_LOAD)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (write_burst_eligible),
      .advance    (write_issue),
      .grant      (write_grant),
      .grant_index(write_grant_client),
      .grant_valid(write_grant_valid)
  );

  tf_fifo #(
      .WIDTH(AW_WIDTH),
      .DEPTH(2)
  ) u_aw (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(write_issue),
      .in_ready(write_aw_ready),
      .in_data({
        write_grant_client,
        write_burst_addr[BEAT_ADDR_WIDTH*write_grant_client+:BEAT_ADDR_WIDTH],
        write_grant_last_beat[3:0],
        write_burst_queue[TF_QUEUE_WIDTH*write_grant_client+:TF_QUEUE_WIDTH]
      }),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data({m_axi_awid, m_axi_awaddr[39:5], m_axi_awlen[3:0], m_axi_awuser}),
      .count()
  );

  assign m_axi_awaddr[4:0] = 5'd0;
  assign m_axi_awlen[7:4]  = 4'd0;

  // W order, one entry per granted burst
  wire                           write_order_valid;
  wire                           write_order_take;
  wire [TF_DMA_CLIENT_WIDTH-1:0] write_order_client;
  wire [                    3:0] write_order_last_beat;

  tf_fifo #(
      .WIDTH(TF_DMA_CLIENT_WIDTH + 4),
      .DEPTH(BURSTS_MAX)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (write_issue),
      .in_ready (write_order_ready),
      .in_data  ({write_grant_client, write_grant_last_beat[3:0]}),
      .out_valid(write_order_valid),
      .out_ready(write_order_take),
      .out_data ({write_order_client, write_order_last_beat}),
      .count    ()
  );

  // Bursts whose AW has been accepted and whose W has not started. W of a
  // burst never goes ahead of its address.
  reg [OUTSTANDING_WIDTH-1:0] write_addressed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addressed <= {OUTSTANDING_WIDTH{1'b0}};
    end else begin
      write_addressed <= write_addressed +
          ((m_axi_awvalid && m_axi_awready) ? OUTSTANDING_ONE : {OUTSTANDING_WIDTH{1'b0}}) -
          (write_order_take ? OUTSTANDING_ONE : {OUTSTANDING_WIDTH{1'b0}});
    end
  end

  // W beats
  reg                            write_active;
  reg  [TF_DMA_CLIENT_WIDTH-1:0] write_client;
  reg  [                    3:0] write_beats_left;
  reg                            write_beat_valid_s1;
  reg  [TF_DMA_CLIENT_WIDTH-1:0] write_beat_client_s1;
  reg                            write_beat_last_s1;
  wire [      W_COUNT_WIDTH-1:0] write_w_count;
  wire                           write_credit;
  wire                           write_start;
  wire                           write_beat;
  wire [TF_DMA_CLIENT_WIDTH-1:0] write_beat_client;
  wire [                    3:0] write_beat_left;
  wire [        CLIENTS*288-1:0] write_buffer_data;

  // One entry of the W FIFO is kept for the beat leaving the RAM, so the
  // credit does not depend on WREADY.
  assign write_credit = ({1'b0, write_w_count} + {2'b00, write_beat_valid_s1}) < W_DEPTH;
  assign write_start = write_credit && !write_active && write_order_valid &&
      (write_addressed != {OUTSTANDING_WIDTH{1'b0}});
  assign write_beat = write_start || (write_credit && write_active);
  assign write_beat_client = write_active ? write_client : write_order_client;
  assign write_beat_left = write_active ? write_beats_left : write_order_last_beat;
  assign write_order_take = write_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_active         <= 1'b0;
      write_client         <= {TF_DMA_CLIENT_WIDTH{1'b0}};
      write_beats_left     <= 4'd0;
      write_beat_valid_s1  <= 1'b0;
      write_beat_client_s1 <= {TF_DMA_CLIENT_WIDTH{1'b0}};
      write_beat_last_s1   <= 1'b0;
    end else begin
      if (write_beat) begin
        write_active     <= (write_beat_left != 4'd0);
        write_client     <= write_beat_client;
        write_beats_left <= write_beat_left - 4'd1;
      end
      write_beat_valid_s1 <= write_beat;
      if (write_beat) begin
        write_beat_client_s1 <= write_beat_client;
        write_beat_last_s1   <= (write_beat_left == 4'd0);
      end
    end
  end

  wire [BEAT_WIDTH-1:0] write_beat_data_s1;
  assign write_beat_data_s1 = write_buffer_data[BEAT_WIDTH*write_beat_client_s1+:BEAT_WIDTH];

  tf_fifo #(
      .WIDTH(W_WIDTH),
      .DEPTH(W_DEPTH)
  ) u_w (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (write_beat_valid_s1),
      .in_ready (),
      .in_data  ({write_beat_last_s1, write_beat_data_s1}),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data ({m_axi_wlast, m_axi_wstrb, m_axi_wdata}),
      .count    (write_w_count)
  );

  // B intake
  reg                           write_b_valid_s1;
  reg [TF_DMA_CLIENT_WIDTH-1:0] write_b_client_s1;
  reg                           write_b_error_s1;

  assign m_axi_bready = dma_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_b_valid_s1  <= 1'b0;
      write_b_client_s1 <= {TF_DMA_CLIENT_WIDTH{1'b0}};
      write_b_error_s1  <= 1'b0;
    end else begin
      write_b_valid_s1 <= m_axi_bvalid && dma_run && ({1'b0, m_axi_bid} < CLIENT_COUNT);
      if (m_axi_bvalid) begin
        write_b_client_s1 <= m_axi_bid[TF_DMA_CLIENT_WIDTH-1:0];
        write_b_error_s1  <= m_axi_bresp[1];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_outstanding <= {OUTSTANDING_WIDTH{1'b0}};
    end else begin
      write_outstanding <= write_outstanding + (write_issue ? OUTSTANDING_ONE : {OUTSTANDING_WIDTH{1'b0}}) -
          (write_b_valid_s1 ? OUTSTANDING_ONE : {OUTSTANDING_WIDTH{1'b0}});
    end
  end

  // clients
  wire [CLIENTS-1:0] write_result_mine;

  genvar client;
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_client
      localparam [TF_DMA_CLIENT_WIDTH-1:0] CLIENT_INDEX = client;

      wire [ORDER_COUNT_WIDTH-1:0] order_count;
      wire [      COUNT_WIDTH-1:0] buffer_unclaimed;
      wire                         claim;

      tf_dma_intake #(
          .ORDER_DEPTH      (ORDER_DEPTH),
          .ORDER_COUNT_WIDTH(ORDER_COUNT_WIDTH)
      ) u_intake (
          .clk           (clk),
          .rst_n         (rst_n),
          .dma_run       (dma_run),
          .req_valid     (wr_req_valid[client]),
          .req_ready     (wr_req_ready[client]),
          .req_queue     (wr_req_queue[3*client+:3]),
          .req_region    (wr_req_region[client]),
          .req_addr      (wr_req_addr[40*client+5+:BEAT_ADDR_WIDTH]),
          .req_beats     (wr_req_beats[12*client+:12]),
          .check_request (write_check_request[client]),
          .check_take    (write_check_take[client]),
          .check_queue   (write_request_queue[3*client+:3]),
          .check_region  (write_request_region[client]),
          .check_addr    (write_request_addr[BEAT_ADDR_WIDTH*client+:BEAT_ADDR_WIDTH]),
          .check_beats   (write_request_beats[12*client+:12]),
          .check_inflight(write_check_inflight[2*client+:2]),
          .order_count   (order_count),
          .result_valid  (write_result_mine[client]),
          .result_ok     (write_result_ok),
          .result_queue  (write_result_queue),
          .result_addr   (write_result_addr),
          .result_beats  (write_result_beats),
          .burst_valid   (write_burst_valid[client]),
          .burst_addr    (write_burst_addr[BEAT_ADDR_WIDTH*client+:BEAT_ADDR_WIDTH]),
          .burst_length  (write_burst_length[5*client+:5]),
          .burst_last    (write_burst_last[client]),
          .burst_queue   (write_burst_queue[3*client+:3]),
          .burst_take    (claim)
      );

      assign write_result_mine[client] = write_result_valid && (write_result_client == CLIENT_INDEX);
      assign claim = write_issue && write_grant[client];
      assign write_burst_eligible[client] = write_burst_valid[client] &&
          (buffer_unclaimed >= {{(COUNT_WIDTH - 5) {1'b0}}, write_burst_length[5*client+:5]});

      // buffer and answers
      tf_dma_wbuf #(
          .DEPTH      (BUFFER_DEPTH),
          .ORDER_DEPTH(ORDER_DEPTH),
          .BURST_DEPTH(BURSTS_MAX)
      ) u_wbuf (
          .clk             (clk),
          .rst_n           (rst_n),
          .dma_run         (dma_run),
          .order_push      (write_result_mine[client]),
          .order_refused   (!write_result_ok),
          .order_beats     (write_result_beats),
          .order_queue     (write_result_queue),
          .order_count     (order_count),
          .wr_valid        (wr_valid[client]),
          .wr_ready        (wr_ready[client]),
          .wr_data         (wr_data[256*client+:256]),
          .wr_strb         (wr_strb[32*client+:32]),
          .buffer_unclaimed(buffer_unclaimed),
          .claim           (claim),
          .claim_length    (write_burst_length[5*client+:5]),
          .claim_last      (write_burst_last[client]),
          .beat_read       (write_beat && (write_beat_client == CLIENT_INDEX)),
          .beat_data       (write_buffer_data[BEAT_WIDTH*client+:BEAT_WIDTH]),
          .b_valid         (write_b_valid_s1 && (write_b_client_s1 == CLIENT_INDEX)),
          .b_error         (write_b_error_s1),
          .wr_resp_valid   (wr_resp_valid[client]),
          .wr_resp_ready   (wr_resp_ready[client]),
          .wr_resp_status  (wr_resp_status[2*client+:2]),
          .wr_resp_queue   (wr_answer_queue[3*client+:3])
      );
    end
  endgenerate

endmodule
