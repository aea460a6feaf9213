// Toile-FEC top level
module tf_top (
    input clk,
    input rst_n,

    input         s_axil_awvalid,
    output        s_axil_awready,
    input  [15:0] s_axil_awaddr,
    input  [ 2:0] s_axil_awprot,
    input         s_axil_wvalid,
    output        s_axil_wready,
    input  [31:0] s_axil_wdata,
    input  [ 3:0] s_axil_wstrb,
    output        s_axil_bvalid,
    input         s_axil_bready,
    output [ 1:0] s_axil_bresp,
    input         s_axil_arvalid,
    output        s_axil_arready,
    input  [15:0] s_axil_araddr,
    input  [ 2:0] s_axil_arprot,
    output        s_axil_rvalid,
    input         s_axil_rready,
    output [31:0] s_axil_rdata,
    output [ 1:0] s_axil_rresp,

    output         m_axi_awvalid,
    input          m_axi_awready,
    output [  3:0] m_axi_awid,
    output [ 39:0] m_axi_awaddr,
    output [  7:0] m_axi_awlen,
    output [  2:0] m_axi_awsize,
    output [  1:0] m_axi_awburst,
    output         m_axi_awlock,
    output [  3:0] m_axi_awcache,
    output [  2:0] m_axi_awprot,
    output [  2:0] m_axi_awuser,
    output         m_axi_wvalid,
    input          m_axi_wready,
    output [255:0] m_axi_wdata,
    output [ 31:0] m_axi_wstrb,
    output         m_axi_wlast,
    input          m_axi_bvalid,
    output         m_axi_bready,
    input  [  3:0] m_axi_bid,
    input  [  1:0] m_axi_bresp,
    output         m_axi_arvalid,
    input          m_axi_arready,
    output [  3:0] m_axi_arid,
    output [ 39:0] m_axi_araddr,
    output [  7:0] m_axi_arlen,
    output [  2:0] m_axi_arsize,
    output [  1:0] m_axi_arburst,
    output         m_axi_arlock,
    output [  3:0] m_axi_arcache,
    output [  2:0] m_axi_arprot,
    output [  2:0] m_axi_aruser,
    input          m_axi_rvalid,
    output         m_axi_rready,
    input  [  3:0] m_axi_rid,
    input  [255:0] m_axi_rdata,
    input  [  1:0] m_axi_rresp,
    input          m_axi_rlast,

    output [7:0] irq
);

  `include "tf_defs.vh"

  localparam CLIENTS = TF_DMA_CLIENTS;

  // resets
  wire top_rst_n;
  wire top_unit_reset;
  wire top_unit_rst_n;

  tf_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(top_rst_n)
  );

  // The soft reset pulse from tf_qm is a flop output, so gating it into the
  // reset of the units is glitch free. It goes through its own synchronizer
  // so that the release is clean as well.
  tf_rst_sync u_unit_rst_sync (
      .clk      (clk),
      .rst_n_in (top_rst_n & ~top_unit_reset),
      .rst_n_out(top_unit_rst_n)
  );

  // DMA client ports, client c in slice c. The answers to clients 1 to 7
  // have no reader until their units are instantiated.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    CLIENTS-1:0] top_rd_req_valid;
  wire [    CLIENTS-1:0] top_rd_req_ready;
  wire [  CLIENTS*3-1:0] top_rd_req_queue;
  wire [    CLIENTS-1:0] top_rd_req_region;
  wire [ CLIENTS*40-1:0] top_rd_req_addr;
  wire [ CLIENTS*12-1:0] top_rd_req_beats;
  wire [    CLIENTS-1:0] top_rd_valid;
  wire [    CLIENTS-1:0] top_rd_ready;
  wire [CLIENTS*256-1:0] top_rd_data;
  wire [    CLIENTS-1:0] top_rd_last;
  wire [  CLIENTS*2-1:0] top_rd_status;
  wire [    CLIENTS-1:0] top_wr_req_valid;
  wire [    CLIENTS-1:0] top_wr_req_ready;
  wire [  CLIENTS*3-1:0] top_wr_req_queue;
  wire [    CLIENTS-1:0] top_wr_req_region;
  wire [ CLIENTS*40-1:0] top_wr_req_addr;
  wire [ CLIENTS*12-1:0] top_wr_req_beats;
  wire [    CLIENTS-1:0] top_wr_valid;
  wire [    CLIENTS-1:0] top_wr_ready;
  wire [CLIENTS*256-1:0] top_wr_data;
  wire [ CLIENTS*32-1:0] top_wr_strb;
  wire [    CLIENTS-1:0] top_wr_last;
  wire [    CLIENTS-1:0] top_wr_resp_valid;
  wire [    CLIENTS-1:0] top_wr_resp_ready;
  wire [  CLIENTS*2-1:0] top_wr_resp_status;
  /* verilator lint_on UNUSEDSIGNAL */

  // Clients 1 to 7 are tied off until the load path, output, encoder and
  // table loader units are instantiated
  assign top_rd_req_valid[CLIENTS-1:1]     = {(CLIENTS - 1) {1'b0}};
  assign top_rd_req_queue[CLIENTS*3-1:3]   = {(CLIENTS - 1) * 3{1'b0}};
  assign top_rd_req_region[CLIENTS-1:1]    = {(CLIENTS - 1) {1'b0}};
  assign top_rd_req_addr[CLIENTS*40-1:40]  = {(CLIENTS - 1) * 40{1'b0}};
  assign top_rd_req_beats[CLIENTS*12-1:12] = {(CLIENTS - 1) * 12{1'b0}};
  assign top_rd_ready[CLIENTS-1:1]         = {(CLIENTS - 1) {1'b1}};
  assign top_wr_req_valid[CLIENTS-1:1]     = {(CLIENTS - 1) {1'b0}};
  assign top_wr_req_queue[CLIENTS*3-1:3]   = {(CLIENTS - 1) * 3{1'b0}};
  assign top_wr_req_region[CLIENTS-1:1]    = {(CLIENTS - 1) {1'b0}};
  assign top_wr_req_addr[CLIENTS*40-1:40]  = {(CLIENTS - 1) * 40{1'b0}};
  assign top_wr_req_beats[CLIENTS*12-1:12] = {(CLIENTS - 1) * 12{1'b0}};
  assign top_wr_valid[CLIENTS-1:1]         = {(CLIENTS - 1) {1'b0}};
  assign top_wr_data[CLIENTS*256-1:256]    = {(CLIENTS - 1) * 256{1'b0}};
  assign top_wr_strb[CLIENTS*32-1:32]      = {(CLIENTS - 1) * 32{1'b0}};
  assign top_wr_last[CLIENTS-1:1]          = {(CLIENTS - 1) {1'b0}};
  assign top_wr_resp_ready[CLIENTS-1:1]    = {(CLIENTS - 1) {1'b1}};

  // queue manager, the job side outputs wait for tf_sch, tf_eng and tf_out
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          8*40-1:0] top_window_base;
  wire [          8*40-1:0] top_window_limit;
  wire [          8*40-1:0] top_harq_base;
  wire [          8*40-1:0] top_harq_limit;
  wire [               7:0] top_queue_busy;
  wire [               7:0] top_head_valid;
  wire [8*TF_JOB_WIDTH-1:0] top_head_job;
  wire [               7:0] top_head_pop;
  wire                      top_return_valid;
  wire                      top_return_ready;
  wire [  TF_JOB_WIDTH-1:0] top_return_job;
  wire                      top_end_valid;
  wire                      top_end_ready;
  wire [               6:0] top_end_handle;
  wire [               3:0] top_end_status;
  wire [               4:0] top_end_half_iterations;
  wire [              31:0] top_end_cycles;
  wire [               7:0] top_abort_mask;
  wire [               2:0] top_stat_queue;
  wire [               1:0] top_stat_select;
  wire [              63:0] top_stat_value;
  wire [               7:0] top_stat_clear;
  wire [               7:0] top_table_clear;
  wire [           8*8-1:0] top_weight;
  wire [           8*4-1:0] top_inflight_cap;
  wire [               7:0] top_latency_class;
  wire [              15:0] top_drr_quantum;
  wire [               7:0] top_half_iteration_cost;
  wire [              15:0] top_correction_clamp;
  /* verilator lint_on UNUSEDSIGNAL */

  // Tied off until tf_sch and tf_out are instantiated, so checked jobs wait
  // at the head of their queue
  assign top_head_pop            = 8'd0;
  assign top_return_valid        = 1'b0;
  assign top_return_job          = {TF_JOB_WIDTH{1'b0}};
  assign top_end_valid           = 1'b0;
  assign top_end_handle          = 7'd0;
  assign top_end_status          = TF_STATUS_OK;
  assign top_end_half_iterations = 5'd0;
  assign top_end_cycles          = 32'd0;

  tf_qm #(
      .JOB_WIDTH(TF_JOB_WIDTH)
  ) u_qm (
      .clk                   (clk),
      .rst_n                 (top_rst_n),
      .unit_rst_n            (top_unit_rst_n),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awprot         (s_axil_awprot),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arprot         (s_axil_arprot),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .irq                   (irq),
      .qm_rd_req_valid       (top_rd_req_valid[TF_DMA_CLIENT_QM]),
      .dma_rd_req_ready      (top_rd_req_ready[TF_DMA_CLIENT_QM]),
      .qm_rd_req_queue       (top_rd_req_queue[2:0]),
      .qm_rd_req_region      (top_rd_req_region[TF_DMA_CLIENT_QM]),
      .qm_rd_req_addr        (top_rd_req_addr[39:0]),
      .qm_rd_req_beats       (top_rd_req_beats[11:0]),
      .dma_rd_valid          (top_rd_valid[TF_DMA_CLIENT_QM]),
      .qm_rd_ready           (top_rd_ready[TF_DMA_CLIENT_QM]),
      .dma_rd_data           (top_rd_data[255:0]),
      .dma_rd_last           (top_rd_last[TF_DMA_CLIENT_QM]),
      .dma_rd_status         (top_rd_status[1:0]),
      .qm_wr_req_valid       (top_wr_req_valid[TF_DMA_CLIENT_QM]),
      .dma_wr_req_ready      (top_wr_req_ready[TF_DMA_CLIENT_QM]),
      .qm_wr_req_queue       (top_wr_req_queue[2:0]),
      .qm_wr_req_region      (top_wr_req_region[TF_DMA_CLIENT_QM]),
      .qm_wr_req_addr        (top_wr_req_addr[39:0]),
      .qm_wr_req_beats       (top_wr_req_beats[11:0]),
      .qm_wr_valid           (top_wr_valid[TF_DMA_CLIENT_QM]),
      .dma_wr_ready          (top_wr_ready[TF_DMA_CLIENT_QM]),
      .qm_wr_data            (top_wr_data[255:0]),
      .qm_wr_strb            (top_wr_strb[31:0]),
      .qm_wr_last            (top_wr_last[TF_DMA_CLIENT_QM]),
      .dma_wr_resp_valid     (top_wr_resp_valid[TF_DMA_CLIENT_QM]),
      .qm_wr_resp_ready      (top_wr_resp_ready[TF_DMA_CLIENT_QM]),
      .dma_wr_resp_status    (top_wr_resp_status[1:0]),
      .qm_window_base        (top_window_base),
      .qm_window_limit       (top_window_limit),
      .qm_harq_base          (top_harq_base),
      .qm_harq_limit         (top_harq_limit),
      .dma_queue_busy        (top_queue_busy),
      .qm_head_valid         (top_head_valid),
      .qm_head_job           (top_head_job),
      .sch_head_pop          (top_head_pop),
      .sch_return_valid      (top_return_valid),
      .sch_return_ready      (top_return_ready),
      .sch_return_job        (top_return_job),
      .end_valid             (top_end_valid),
      .end_ready             (top_end_ready),
      .end_handle            (top_end_handle),
      .end_status            (top_end_status),
      .end_half_iterations   (top_end_half_iterations),
      .end_cycles            (top_end_cycles),
      .qm_abort_mask         (top_abort_mask),
      .stat_queue            (top_stat_queue),
      .stat_select           (top_stat_select),
      .stat_value            (top_stat_value),
      .qm_stat_clear         (top_stat_clear),
      .qm_table_clear        (top_table_clear),
      .qm_unit_reset         (top_unit_reset),
      .qm_weight             (top_weight),
      .qm_inflight_cap       (top_inflight_cap),
      .qm_latency_class      (top_latency_class),
      .qm_drr_quantum        (top_drr_quantum),
      .qm_half_iteration_cost(top_half_iteration_cost),
      .qm_correction_clamp   (top_correction_clamp)
  );

  // DMA
  tf_dma u_dma (
      .clk            (clk),
      .rst_n          (top_unit_rst_n),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awlock   (m_axi_awlock),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awuser   (m_axi_awuser),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arlock   (m_axi_arlock),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_aruser   (m_axi_aruser),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .rd_req_valid   (top_rd_req_valid),
      .rd_req_ready   (top_rd_req_ready),
      .rd_req_queue   (top_rd_req_queue),
      .rd_req_region  (top_rd_req_region),
      .rd_req_addr    (top_rd_req_addr),
      .rd_req_beats   (top_rd_req_beats),
      .rd_valid       (top_rd_valid),
      .rd_ready       (top_rd_ready),
      .rd_data        (top_rd_data),
      .rd_last        (top_rd_last),
      .rd_status      (top_rd_status),
      .wr_req_valid   (top_wr_req_valid),
      .wr_req_ready   (top_wr_req_ready),
      .wr_req_queue   (top_wr_req_queue),
      .wr_req_region  (top_wr_req_region),
      .wr_req_addr    (top_wr_req_addr),
      .wr_req_beats   (top_wr_req_beats),
      .wr_valid       (top_wr_valid),
      .wr_ready       (top_wr_ready),
      .wr_data        (top_wr_data),
      .wr_strb        (top_wr_strb),
      .wr_last        (top_wr_last),
      .wr_resp_valid  (top_wr_resp_valid),
      .wr_resp_ready  (top_wr_resp_ready),
      .wr_resp_status (top_wr_resp_status),
      .qm_window_base (top_window_base),
      .qm_window_limit(top_window_limit),
      .qm_harq_base   (top_harq_base),
      .qm_harq_limit  (top_harq_limit),
      .dma_queue_busy (top_queue_busy)
  );

  // statistics
  tf_out_stats u_out_stats (
      .clk                (clk),
      .rst_n              (top_unit_rst_n),
      .end_accept         (top_end_valid && top_end_ready),
      .end_queue          (top_end_handle[6:4]),
      .end_status         (top_end_status),
      .end_half_iterations(top_end_half_iterations),
      .end_cycles         (top_end_cycles),
      .stat_clear         (top_stat_clear),
      .stat_queue         (top_stat_queue),
      .stat_select        (top_stat_select),
      .stat_value         (top_stat_value)
  );

endmodule
