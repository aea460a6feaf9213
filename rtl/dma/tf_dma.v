// AXI4 master shared by the nine DMA clients. Reads and writes run in
// separate engines with their own region check, burst split and arbiter,
// and a per-queue count of open requests drives dma_queue_busy. Nothing is
// accepted until the cycle after reset is released.
module tf_dma #(
    parameter CLIENTS = 9,
    parameter [CLIENTS*9-1:0] READ_BUFFER_DEPTH = {
      9'd128, 9'd32, 9'd32, 9'd32, 9'd32, 9'd32, 9'd32, 9'd128, 9'd32
    },
    parameter WRITE_BUFFER_DEPTH = 32
) (
    input clk,
    input rst_n,

    // AXI4 write address
    output        m_axi_awvalid,
    input         m_axi_awready,
    output [ 3:0] m_axi_awid,
    output [39:0] m_axi_awaddr,
    output [ 7:0] m_axi_awlen,
    output [ 2:0] m_axi_awsize,
    output [ 1:0] m_axi_awburst,
    output        m_axi_awlock,
    output [ 3:0] m_axi_awcache,
    output [ 2:0] m_axi_awprot,
    output [ 2:0] m_axi_awuser,

    // AXI4 write data and response
    output         m_axi_wvalid,
    input          m_axi_wready,
    output [255:0] m_axi_wdata,
    output [ 31:0] m_axi_wstrb,
    output         m_axi_wlast,
    input          m_axi_bvalid,
    output         m_axi_bready,
    input  [  3:0] m_axi_bid,
    input  [  1:0] m_axi_bresp,

    // AXI4 read address
    output        m_axi_arvalid,
    input         m_axi_arready,
    output [ 3:0] m_axi_arid,
    output [39:0] m_axi_araddr,
    output [ 7:0] m_axi_arlen,
    output [ 2:0] m_axi_arsize,
    output [ 1:0] m_axi_arburst,
    output        m_axi_arlock,
    output [ 3:0] m_axi_arcache,
    output [ 2:0] m_axi_arprot,
    output [ 2:0] m_axi_aruser,

    // AXI4 read data
    input          m_axi_rvalid,
    output         m_axi_rready,
    input  [  3:0] m_axi_rid,
    input  [255:0] m_axi_rdata,
    input  [  1:0] m_axi_rresp,
    input          m_axi_rlast,

    // client reads
    input  [    CLIENTS-1:0] rd_req_valid,
    output [    CLIENTS-1:0] rd_req_ready,
    input  [  CLIENTS*3-1:0] rd_req_queue,
    input  [    CLIENTS-1:0] rd_req_region,
    input  [ CLIENTS*40-1:0] rd_req_addr,
    input  [ CLIENTS*12-1:0] rd_req_beats,
    output [    CLIENTS-1:0] rd_valid,
    input  [    CLIENTS-1:0] rd_ready,
    output [CLIENTS*256-1:0] rd_data,
    output [    CLIENTS-1:0] rd_last,
    output [  CLIENTS*2-1:0] rd_status,

    // client writes
    input  [    CLIENTS-1:0] wr_req_valid,
    output [    CLIENTS-1:0] wr_req_ready,
    input  [  CLIENTS*3-1:0] wr_req_queue,
    input  [    CLIENTS-1:0] wr_req_region,
    input  [ CLIENTS*40-1:0] wr_req_addr,
    input  [ CLIENTS*12-1:0] wr_req_beats,
    input  [    CLIENTS-1:0] wr_valid,
    output [    CLIENTS-1:0] wr_ready,
    input  [CLIENTS*256-1:0] wr_data,
    input  [ CLIENTS*32-1:0] wr_strb,
    // unused, beats are counted per request
    /* verilator lint_off UNUSEDSIGNAL */
    input  [    CLIENTS-1:0] wr_last,
    /* verilator lint_on UNUSEDSIGNAL */
    output [    CLIENTS-1:0] wr_resp_valid,
    input  [    CLIENTS-1:0] wr_resp_ready,
    output [  CLIENTS*2-1:0] wr_resp_status,

    // queue regions
    input [8*40-1:0] qm_window_base,
    input [8*40-1:0] qm_window_limit,
    input [8*40-1:0] qm_harq_base,
    input [8*40-1:0] qm_harq_limit,

    output [7:0] dma_queue_busy
);

  `include "tf_defs.vh"

  localparam [2:0] BEAT_SIZE = 3'd5;
  localparam [1:0] BURST_INCR = 2'd1;
  localparam [3:0] CACHE_MODIFIABLE = 4'b0011;

  // run flag
  reg dma_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_run <= 1'b0;
    end else begin
      dma_run <= 1'b1;
    end
  end

  // fixed burst attributes
  assign m_axi_awsize  = BEAT_SIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = CACHE_MODIFIABLE;
  assign m_axi_awprot  = 3'd0;
  assign m_axi_arsize  = BEAT_SIZE;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = CACHE_MODIFIABLE;
  assign m_axi_arprot  = 3'd0;

  // engines
  wire [CLIENTS*TF_QUEUE_WIDTH-1:0] dma_read_answer_queue;
  wire [CLIENTS*TF_QUEUE_WIDTH-1:0] dma_write_answer_queue;

  tf_dma_read #(
      .CLIENTS     (CLIENTS),
      .BUFFER_DEPTH(READ_BUFFER_DEPTH)
  ) u_read (
      .clk            (clk),
      .rst_n          (rst_n),
      .dma_run        (dma_run),
      .rd_req_valid   (rd_req_valid),
      .rd_req_ready   (rd_req_ready),
      .rd_req_queue   (rd_req_queue),
      .rd_req_region  (rd_req_region),
      .rd_req_addr    (rd_req_addr),
      .rd_req_beats   (rd_req_beats),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd_data        (rd_data),
      .rd_last        (rd_last),
      .rd_status      (rd_status),
      .rd_answer_queue(dma_read_answer_queue),
      .qm_window_base (qm_window_base),
      .qm_window_limit(qm_window_limit),
      .qm_harq_base   (qm_harq_base),
      .qm_harq_limit  (qm_harq_limit),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_aruser   (m_axi_aruser),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast)
  );

  tf_dma_write #(
      .CLIENTS     (CLIENTS),
      .BUFFER_DEPTH(WRITE_BUFFER_DEPTH)
  ) u_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .dma_run        (dma_run),
      .wr_req_valid   (wr_req_valid),
      .wr_req_ready   (wr_req_ready),
      .wr_req_queue   (wr_req_queue),
      .wr_req_region  (wr_req_region),
      .wr_req_addr    (wr_req_addr),
      .wr_req_beats   (wr_req_beats),
      .wr_valid       (wr_valid),
      .wr_ready       (wr_ready),
      .wr_data        (wr_data),
      .wr_strb        (wr_strb),
      .wr_resp_valid  (wr_resp_valid),
      .wr_resp_ready  (wr_resp_ready),
      .wr_resp_status (wr_resp_status),
      .wr_answer_queue(dma_write_answer_queue),
      .qm_window_base (qm_window_base),
      .qm_window_limit(qm_window_limit),
      .qm_harq_base   (qm_harq_base),
      .qm_harq_limit  (qm_harq_limit),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awuser   (m_axi_awuser),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp)
  );

  // queue busy
  tf_dma_busy #(
      .PORTS      (2 * CLIENTS),
      .COUNT_WIDTH(4)
  ) u_busy (
      .clk           (clk),
      .rst_n         (rst_n),
      .accept_valid  ({wr_req_valid & wr_req_ready, rd_req_valid & rd_req_ready}),
      .accept_queue  ({wr_req_queue, rd_req_queue}),
      .answer_valid  ({wr_resp_valid & wr_resp_ready, rd_valid & rd_ready & rd_last}),
      .answer_queue  ({dma_write_answer_queue, dma_read_answer_queue}),
      .dma_queue_busy(dma_queue_busy)
  );

endmodule
