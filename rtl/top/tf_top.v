// Toile-FEC top level. tf_qm fetches jobs for tf_sch, which sends decode jobs
// through the load path tf_rr to the four engines and encode and demap jobs to
// tf_enc and tf_dmp_job. tf_out, tf_enc and tf_dmp_job report the ends of their
// jobs to tf_qm, and all memory traffic goes through the nine clients of
// tf_dma. The units run on the unit reset, except the register slave and the
// soft reset sequencer in tf_qm.
module tf_top (
    input clk,
    input rst_n,

    // AXI4-Lite register slave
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

    // AXI4 master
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

    // interrupts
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

  // The soft reset from tf_qm is a flop output, so gating it into the unit
  // reset is glitch free. It gets its own synchronizer for a clean release.
  tf_rst_sync u_unit_rst_sync (
      .clk      (clk),
      .rst_n_in (top_rst_n & ~top_unit_reset),
      .rst_n_out(top_unit_rst_n)
  );

  // DMA client ports, client c in slice c
  wire [    CLIENTS-1:0] top_rd_req_valid;
  wire [  CLIENTS*3-1:0] top_rd_req_queue;
  wire [    CLIENTS-1:0] top_rd_req_region;
  wire [ CLIENTS*40-1:0] top_rd_req_addr;
  wire [ CLIENTS*12-1:0] top_rd_req_beats;
  wire [    CLIENTS-1:0] top_rd_ready;
  wire [    CLIENTS-1:0] top_wr_req_valid;
  wire [  CLIENTS*3-1:0] top_wr_req_queue;
  wire [    CLIENTS-1:0] top_wr_req_region;
  wire [ CLIENTS*40-1:0] top_wr_req_addr;
  wire [ CLIENTS*12-1:0] top_wr_req_beats;
  wire [    CLIENTS-1:0] top_wr_valid;
  wire [CLIENTS*256-1:0] top_wr_data;
  wire [ CLIENTS*32-1:0] top_wr_strb;
  wire [    CLIENTS-1:0] top_wr_last;
  wire [    CLIENTS-1:0] top_wr_resp_ready;

  // unread by the tied-off clients 2 and 4 to 7
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    CLIENTS-1:0] top_rd_req_ready;
  wire [    CLIENTS-1:0] top_rd_valid;
  wire [CLIENTS*256-1:0] top_rd_data;
  wire [    CLIENTS-1:0] top_rd_last;
  wire [  CLIENTS*2-1:0] top_rd_status;
  wire [    CLIENTS-1:0] top_wr_req_ready;
  wire [    CLIENTS-1:0] top_wr_ready;
  wire [    CLIENTS-1:0] top_wr_resp_valid;
  wire [  CLIENTS*2-1:0] top_wr_resp_status;
  /* verilator lint_on UNUSEDSIGNAL */

  // output client writes only
  assign top_rd_req_valid[TF_DMA_CLIENT_OUT]        = 1'b0;
  assign top_rd_req_queue[TF_DMA_CLIENT_OUT*3+:3]   = 3'd0;
  assign top_rd_req_region[TF_DMA_CLIENT_OUT]       = 1'b0;
  assign top_rd_req_addr[TF_DMA_CLIENT_OUT*40+:40]  = 40'd0;
  assign top_rd_req_beats[TF_DMA_CLIENT_OUT*12+:12] = 12'd0;
  assign top_rd_ready[TF_DMA_CLIENT_OUT]            = 1'b1;

  // queue manager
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
  wire                      top_out_end_valid;
  wire                      top_out_end_ready;
  wire [               6:0] top_out_end_handle;
  wire [               3:0] top_out_end_status;
  wire [               4:0] top_out_end_half_iterations;
  wire [              31:0] top_out_end_cycles;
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
  tf_dma #(
      .CLIENTS(CLIENTS)
  ) u_dma (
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

  // scheduler
  wire [  TF_ENGINES-1:0] top_job_valid;
  wire                    top_job_slot;
  wire [TF_JOB_WIDTH-1:0] top_job_word;
  wire [2*TF_ENGINES-1:0] top_slot_busy;
  wire [2*TF_ENGINES-1:0] top_slot_started;
  wire [  TF_ENGINES-1:0] top_cancel_valid;
  wire                    top_cancel_slot;
  wire [  TF_ENGINES-1:0] top_cancel_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // tf_sch fills only free slots, so only tf_top_chk reads job_ready
  wire [  TF_ENGINES-1:0] top_job_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    top_cmd_valid;
  wire                    top_cmd_ready;
  wire [TF_JOB_WIDTH-1:0] top_cmd_job;
  wire [             1:0] top_cmd_engine;
  wire                    top_cmd_slot;
  wire                    top_cmd_cancel;
  wire                    top_sch_invalidate_valid;
  wire [             2:0] top_sch_invalidate_queue;
  wire [            39:0] top_sch_invalidate_address;
  wire [            13:0] top_sch_invalidate_k;

  // encoder and demap job unit
  wire                    top_enc_job_valid;
  wire                    top_enc_job_ready;
  wire [TF_JOB_WIDTH-1:0] top_enc_job_word;
  wire                    top_enc_unit_busy;
  wire                    top_dmp_job_valid;
  wire                    top_dmp_job_ready;
  wire [TF_JOB_WIDTH-1:0] top_dmp_job_word;
  wire                    top_dmp_unit_busy;

  tf_sch #(
      .QUEUES   (TF_QUEUES),
      .ENGINES  (TF_ENGINES),
      .JOB_WIDTH(TF_JOB_WIDTH)
  ) u_sch (
      .clk                   (clk),
      .rst_n                 (top_unit_rst_n),
      .qm_head_valid         (top_head_valid),
      .qm_head_job           (top_head_job),
      .sch_head_pop          (top_head_pop),
      .qm_weight             (top_weight),
      .qm_inflight_cap       (top_inflight_cap),
      .qm_latency_class      (top_latency_class),
      .qm_drr_quantum        (top_drr_quantum),
      .qm_half_iteration_cost(top_half_iteration_cost),
      .qm_correction_clamp   (top_correction_clamp),
      .eng_slot_busy         (top_slot_busy),
      .eng_slot_started      (top_slot_started),
      .sch_job_valid         (top_job_valid),
      .sch_job_slot          (top_job_slot),
      .sch_job_word          (top_job_word),
      .sch_cancel_valid      (top_cancel_valid),
      .sch_cancel_slot       (top_cancel_slot),
      .eng_cancel_ready      (top_cancel_ready),
      .cmd_valid             (top_cmd_valid),
      .cmd_ready             (top_cmd_ready),
      .cmd_job               (top_cmd_job),
      .cmd_engine            (top_cmd_engine),
      .cmd_slot              (top_cmd_slot),
      .cmd_cancel            (top_cmd_cancel),
      .sch_enc_job_valid     (top_enc_job_valid),
      .enc_job_ready         (top_enc_job_ready),
      .sch_enc_job_word      (top_enc_job_word),
      .enc_unit_busy         (top_enc_unit_busy),
      .sch_dmp_job_valid     (top_dmp_job_valid),
      .dmp_job_ready         (top_dmp_job_ready),
      .sch_dmp_job_word      (top_dmp_job_word),
      .dmp_unit_busy         (top_dmp_unit_busy),
      .sch_return_valid      (top_return_valid),
      .sch_return_ready      (top_return_ready),
      .sch_return_job        (top_return_job),
      .end_valid             (top_end_valid),
      .end_ready             (top_end_ready),
      .end_handle            (top_end_handle),
      .end_status            (top_end_status),
      .end_cycles            (top_end_cycles),
      .sch_invalidate_valid  (top_sch_invalidate_valid),
      .sch_invalidate_queue  (top_sch_invalidate_queue),
      .sch_invalidate_address(top_sch_invalidate_address),
      .sch_invalidate_k      (top_sch_invalidate_k)
  );

  // Table invalidation. The engines take one invalidation a cycle, but tf_qm
  // can end several queue resets at once. We hold the clears pending and send
  // one a cycle in round robin while tf_sch is silent, because an invalidation
  // of tf_sch must reach the engine before the table load of its job. A clear
  // waits at most 16 cycles, far less than a reset queue needs to fetch and
  // dispatch a new job.
  reg     [7:0] top_clear_pending;
  reg     [2:0] top_clear_last;
  reg     [2:0] top_clear_queue;
  reg     [2:0] top_clear_candidate;
  wire          top_clear_send = |top_clear_pending && !top_sch_invalidate_valid;

  integer       step;

  always @(*) begin
    top_clear_queue = top_clear_last;
    top_clear_candidate = top_clear_last;
    for (step = 8; step > 0; step = step - 1) begin
      top_clear_candidate = top_clear_last + step[2:0];
      if (top_clear_pending[top_clear_candidate]) begin
        top_clear_queue = top_clear_candidate;
      end
    end
  end

  always @(posedge clk or negedge top_unit_rst_n) begin
    if (!top_unit_rst_n) begin
      top_clear_pending <= 8'd0;
      top_clear_last    <= 3'd7;
    end else begin
      top_clear_pending <= (top_clear_pending & ~({7'd0, top_clear_send} << top_clear_queue)) |
          top_table_clear;
      if (top_clear_send) begin
        top_clear_last <= top_clear_queue;
      end
    end
  end

  // invalidation to the engines
  wire top_invalidate_valid = top_sch_invalidate_valid || top_clear_send;
  wire [ 2:0] top_invalidate_queue = top_sch_invalidate_valid ? top_sch_invalidate_queue :
      top_clear_queue;
  wire [39:0] top_invalidate_address = top_sch_invalidate_address;
  wire [13:0] top_invalidate_k = top_sch_invalidate_k;
  wire top_invalidate_all_of_queue = !top_sch_invalidate_valid;

  // load path
  wire [TF_ENGINES-1:0] top_load_valid;
  wire [TF_ENGINES-1:0] top_load_ready;
  wire top_load_slot;
  wire [2:0] top_load_bank;
  wire [7:0] top_load_word;
  wire [191:0] top_load_data;
  wire [TF_ENGINES-1:0] top_load_tail_valid;
  wire [95:0] top_load_tail_data;
  wire [TF_ENGINES-1:0] top_load_end_valid;
  wire top_load_end_slot;
  wire [3:0] top_load_end_status;

  // load path symbol input
  wire top_rr_dmp_in_valid;
  wire top_rr_dmp_in_ready;
  wire [255:0] top_rr_dmp_in_symbols;
  wire [2:0] top_rr_dmp_in_count;
  wire [2:0] top_rr_dmp_in_modulation;
  wire [1:0] top_rr_dmp_in_correction;
  wire top_rr_dmp_in_last;
  wire top_rr_dmp_out_valid;
  wire top_rr_dmp_out_ready;
  wire [319:0] top_rr_dmp_out_llr;
  wire [5:0] top_rr_dmp_out_count;
  wire top_rr_dmp_out_last;

  // table verdicts, {engine, slot}
  wire [2*TF_ENGINES-1:0] top_table_known;
  wire [2*TF_ENGINES-1:0] top_table_ok;

  tf_rr u_rr (
      .clk               (clk),
      .rst_n             (top_unit_rst_n),
      .cmd_valid         (top_cmd_valid),
      .cmd_ready         (top_cmd_ready),
      .cmd_job           (top_cmd_job),
      .cmd_engine        (top_cmd_engine),
      .cmd_slot          (top_cmd_slot),
      .cmd_cancel        (top_cmd_cancel),
      .rr_rd_req_valid   (top_rd_req_valid[TF_DMA_CLIENT_LOAD]),
      .dma_rd_req_ready  (top_rd_req_ready[TF_DMA_CLIENT_LOAD]),
      .rr_rd_req_queue   (top_rd_req_queue[TF_DMA_CLIENT_LOAD*3+:3]),
      .rr_rd_req_region  (top_rd_req_region[TF_DMA_CLIENT_LOAD]),
      .rr_rd_req_addr    (top_rd_req_addr[TF_DMA_CLIENT_LOAD*40+:40]),
      .rr_rd_req_beats   (top_rd_req_beats[TF_DMA_CLIENT_LOAD*12+:12]),
      .dma_rd_valid      (top_rd_valid[TF_DMA_CLIENT_LOAD]),
      .rr_rd_ready       (top_rd_ready[TF_DMA_CLIENT_LOAD]),
      .dma_rd_data       (top_rd_data[TF_DMA_CLIENT_LOAD*256+:256]),
      .dma_rd_last       (top_rd_last[TF_DMA_CLIENT_LOAD]),
      .dma_rd_status     (top_rd_status[TF_DMA_CLIENT_LOAD*2+:2]),
      .rr_wr_req_valid   (top_wr_req_valid[TF_DMA_CLIENT_LOAD]),
      .dma_wr_req_ready  (top_wr_req_ready[TF_DMA_CLIENT_LOAD]),
      .rr_wr_req_queue   (top_wr_req_queue[TF_DMA_CLIENT_LOAD*3+:3]),
      .rr_wr_req_region  (top_wr_req_region[TF_DMA_CLIENT_LOAD]),
      .rr_wr_req_addr    (top_wr_req_addr[TF_DMA_CLIENT_LOAD*40+:40]),
      .rr_wr_req_beats   (top_wr_req_beats[TF_DMA_CLIENT_LOAD*12+:12]),
      .rr_wr_valid       (top_wr_valid[TF_DMA_CLIENT_LOAD]),
      .dma_wr_ready      (top_wr_ready[TF_DMA_CLIENT_LOAD]),
      .rr_wr_data        (top_wr_data[TF_DMA_CLIENT_LOAD*256+:256]),
      .rr_wr_strb        (top_wr_strb[TF_DMA_CLIENT_LOAD*32+:32]),
      .rr_wr_last        (top_wr_last[TF_DMA_CLIENT_LOAD]),
      .dma_wr_resp_valid (top_wr_resp_valid[TF_DMA_CLIENT_LOAD]),
      .rr_wr_resp_ready  (top_wr_resp_ready[TF_DMA_CLIENT_LOAD]),
      .dma_wr_resp_status(top_wr_resp_status[TF_DMA_CLIENT_LOAD*2+:2]),
      .dmp_in_valid      (top_rr_dmp_in_valid),
      .dmp_in_ready      (top_rr_dmp_in_ready),
      .dmp_in_symbols    (top_rr_dmp_in_symbols),
      .dmp_in_count      (top_rr_dmp_in_count),
      .dmp_in_modulation (top_rr_dmp_in_modulation),
      .dmp_in_correction (top_rr_dmp_in_correction),
      .dmp_in_last       (top_rr_dmp_in_last),
      .dmp_out_valid     (top_rr_dmp_out_valid),
      .dmp_out_ready     (top_rr_dmp_out_ready),
      .dmp_out_llr       (top_rr_dmp_out_llr),
      .dmp_out_count     (top_rr_dmp_out_count),
      .dmp_out_last      (top_rr_dmp_out_last),
      .load_valid        (top_load_valid),
      .load_ready        (top_load_ready),
      .load_slot         (top_load_slot),
      .load_bank         (top_load_bank),
      .load_word         (top_load_word),
      .load_data         (top_load_data),
      .load_tail_valid   (top_load_tail_valid),
      .load_tail_data    (top_load_tail_data),
      .load_end_valid    (top_load_end_valid),
      .load_end_slot     (top_load_end_slot),
      .load_end_status   (top_load_end_status),
      .eng_table_known   (top_table_known),
      .eng_table_ok      (top_table_ok),
      .qm_abort_mask     (top_abort_mask),
      .qm_harq_base      (top_harq_base)
  );

  // engines
  wire [             TF_ENGINES-1:0] top_res_valid;
  wire [             TF_ENGINES-1:0] top_res_ready;
  wire [TF_ENGINES*TF_JOB_WIDTH-1:0] top_res_job;
  wire [           TF_ENGINES*4-1:0] top_res_status;
  wire [           TF_ENGINES*5-1:0] top_res_half_iterations;
  wire [          TF_ENGINES*32-1:0] top_res_cycles;
  wire [                        7:0] top_res_hard_addr;
  wire [          TF_ENGINES*64-1:0] top_res_hard_data;
  wire [                        9:0] top_res_llr_addr;
  wire [         TF_ENGINES*128-1:0] top_res_llr_data;
  wire [             TF_ENGINES-1:0] top_res_release;
  wire [             TF_ENGINES-1:0] top_res_release_wait;

  genvar engine;
  generate
    for (engine = 0; engine < TF_ENGINES; engine = engine + 1) begin : g_engine
      localparam CLIENT = TF_DMA_CLIENT_TABLE0 + engine;

      tf_eng u_eng (
          .clk                    (clk),
          .rst_n                  (top_unit_rst_n),
          .eng_slot_busy          (top_slot_busy[2*engine+:2]),
          .eng_slot_started       (top_slot_started[2*engine+:2]),
          .eng_table_known        (top_table_known[2*engine+:2]),
          .eng_table_ok           (top_table_ok[2*engine+:2]),
          .cancel_valid           (top_cancel_valid[engine]),
          .cancel_slot            (top_cancel_slot),
          .eng_cancel_ready       (top_cancel_ready[engine]),
          .job_valid              (top_job_valid[engine]),
          .job_ready              (top_job_ready[engine]),
          .job_slot               (top_job_slot),
          .job_word               (top_job_word),
          .load_valid             (top_load_valid[engine]),
          .load_ready             (top_load_ready[engine]),
          .load_slot              (top_load_slot),
          .load_bank              (top_load_bank),
          .load_word              (top_load_word),
          .load_data              (top_load_data),
          .load_tail_valid        (top_load_tail_valid[engine]),
          .load_tail_data         (top_load_tail_data),
          .load_end_valid         (top_load_end_valid[engine]),
          .load_end_slot          (top_load_end_slot),
          .load_end_status        (top_load_end_status),
          .table_rd_req_valid     (top_rd_req_valid[CLIENT]),
          .table_rd_req_ready     (top_rd_req_ready[CLIENT]),
          .table_rd_req_queue     (top_rd_req_queue[CLIENT*3+:3]),
          .table_rd_req_region    (top_rd_req_region[CLIENT]),
          .table_rd_req_addr      (top_rd_req_addr[CLIENT*40+:40]),
          .table_rd_req_beats     (top_rd_req_beats[CLIENT*12+:12]),
          .table_rd_valid         (top_rd_valid[CLIENT]),
          .table_rd_ready         (top_rd_ready[CLIENT]),
          .table_rd_data          (top_rd_data[CLIENT*256+:256]),
          .table_rd_last          (top_rd_last[CLIENT]),
          .table_rd_status        (top_rd_status[CLIENT*2+:2]),
          .invalidate_valid       (top_invalidate_valid),
          .invalidate_queue       (top_invalidate_queue),
          .invalidate_address     (top_invalidate_address),
          .invalidate_k           (top_invalidate_k),
          .invalidate_all_of_queue(top_invalidate_all_of_queue),
          .res_valid              (top_res_valid[engine]),
          .res_ready              (top_res_ready[engine]),
          .res_job                (top_res_job[engine*TF_JOB_WIDTH+:TF_JOB_WIDTH]),
          .res_status             (top_res_status[engine*4+:4]),
          .res_half_iterations    (top_res_half_iterations[engine*5+:5]),
          .res_cycles             (top_res_cycles[engine*32+:32]),
          .res_hard_addr          (top_res_hard_addr),
          .res_hard_data          (top_res_hard_data[engine*64+:64]),
          .res_llr_addr           (top_res_llr_addr),
          .res_llr_data           (top_res_llr_data[engine*128+:128]),
          .res_release            (top_res_release[engine]),
          .res_release_wait       (top_res_release_wait[engine]),
          .qm_abort_mask          (top_abort_mask)
      );

      // table loaders only read
      assign top_wr_req_valid[CLIENT]        = 1'b0;
      assign top_wr_req_queue[CLIENT*3+:3]   = 3'd0;
      assign top_wr_req_region[CLIENT]       = 1'b0;
      assign top_wr_req_addr[CLIENT*40+:40]  = 40'd0;
      assign top_wr_req_beats[CLIENT*12+:12] = 12'd0;
      assign top_wr_valid[CLIENT]            = 1'b0;
      assign top_wr_data[CLIENT*256+:256]    = 256'd0;
      assign top_wr_strb[CLIENT*32+:32]      = 32'd0;
      assign top_wr_last[CLIENT]             = 1'b0;
      assign top_wr_resp_ready[CLIENT]       = 1'b1;
    end
  endgenerate

  // output
  tf_out #(
      .ENGINES  (TF_ENGINES),
      .JOB_WIDTH(TF_JOB_WIDTH)
  ) u_out (
      .clk                (clk),
      .rst_n              (top_unit_rst_n),
      .res_valid          (top_res_valid),
      .res_ready          (top_res_ready),
      .res_job            (top_res_job),
      .res_status         (top_res_status),
      .res_half_iterations(top_res_half_iterations),
      .res_cycles         (top_res_cycles),
      .res_hard_addr      (top_res_hard_addr),
      .res_hard_data      (top_res_hard_data),
      .res_llr_addr       (top_res_llr_addr),
      .res_llr_data       (top_res_llr_data),
      .res_release        (top_res_release),
      .res_release_wait   (top_res_release_wait),
      .out_wr_req_valid   (top_wr_req_valid[TF_DMA_CLIENT_OUT]),
      .dma_wr_req_ready   (top_wr_req_ready[TF_DMA_CLIENT_OUT]),
      .out_wr_req_queue   (top_wr_req_queue[TF_DMA_CLIENT_OUT*3+:3]),
      .out_wr_req_region  (top_wr_req_region[TF_DMA_CLIENT_OUT]),
      .out_wr_req_addr    (top_wr_req_addr[TF_DMA_CLIENT_OUT*40+:40]),
      .out_wr_req_beats   (top_wr_req_beats[TF_DMA_CLIENT_OUT*12+:12]),
      .out_wr_valid       (top_wr_valid[TF_DMA_CLIENT_OUT]),
      .dma_wr_ready       (top_wr_ready[TF_DMA_CLIENT_OUT]),
      .out_wr_data        (top_wr_data[TF_DMA_CLIENT_OUT*256+:256]),
      .out_wr_strb        (top_wr_strb[TF_DMA_CLIENT_OUT*32+:32]),
      .out_wr_last        (top_wr_last[TF_DMA_CLIENT_OUT]),
      .dma_wr_resp_valid  (top_wr_resp_valid[TF_DMA_CLIENT_OUT]),
      .out_wr_resp_ready  (top_wr_resp_ready[TF_DMA_CLIENT_OUT]),
      .dma_wr_resp_status (top_wr_resp_status[TF_DMA_CLIENT_OUT*2+:2]),
      .end_valid          (top_out_end_valid),
      .end_ready          (top_out_end_ready),
      .end_handle         (top_out_end_handle),
      .end_status         (top_out_end_status),
      .end_half_iterations(top_out_end_half_iterations),
      .end_cycles         (top_out_end_cycles),
      .qm_abort_mask      (top_abort_mask)
  );

  // encoder, DMA client 3
  wire        top_enc_end_valid;
  wire        top_enc_end_ready;
  wire [ 6:0] top_enc_end_handle;
  wire [ 3:0] top_enc_end_status;
  wire [ 4:0] top_enc_end_half_iterations;
  wire [31:0] top_enc_end_cycles;

  tf_enc #(
      .JOB_WIDTH(TF_JOB_WIDTH)
  ) u_enc (
      .clk                (clk),
      .rst_n              (top_unit_rst_n),
      .job_valid          (top_enc_job_valid),
      .job_ready          (top_enc_job_ready),
      .job_word           (top_enc_job_word),
      .unit_busy          (top_enc_unit_busy),
      .enc_rd_req_valid   (top_rd_req_valid[TF_DMA_CLIENT_ENC]),
      .dma_rd_req_ready   (top_rd_req_ready[TF_DMA_CLIENT_ENC]),
      .enc_rd_req_queue   (top_rd_req_queue[TF_DMA_CLIENT_ENC*3+:3]),
      .enc_rd_req_region  (top_rd_req_region[TF_DMA_CLIENT_ENC]),
      .enc_rd_req_addr    (top_rd_req_addr[TF_DMA_CLIENT_ENC*40+:40]),
      .enc_rd_req_beats   (top_rd_req_beats[TF_DMA_CLIENT_ENC*12+:12]),
      .dma_rd_valid       (top_rd_valid[TF_DMA_CLIENT_ENC]),
      .enc_rd_ready       (top_rd_ready[TF_DMA_CLIENT_ENC]),
      .dma_rd_data        (top_rd_data[TF_DMA_CLIENT_ENC*256+:256]),
      .dma_rd_last        (top_rd_last[TF_DMA_CLIENT_ENC]),
      .dma_rd_status      (top_rd_status[TF_DMA_CLIENT_ENC*2+:2]),
      .enc_wr_req_valid   (top_wr_req_valid[TF_DMA_CLIENT_ENC]),
      .dma_wr_req_ready   (top_wr_req_ready[TF_DMA_CLIENT_ENC]),
      .enc_wr_req_queue   (top_wr_req_queue[TF_DMA_CLIENT_ENC*3+:3]),
      .enc_wr_req_region  (top_wr_req_region[TF_DMA_CLIENT_ENC]),
      .enc_wr_req_addr    (top_wr_req_addr[TF_DMA_CLIENT_ENC*40+:40]),
      .enc_wr_req_beats   (top_wr_req_beats[TF_DMA_CLIENT_ENC*12+:12]),
      .enc_wr_valid       (top_wr_valid[TF_DMA_CLIENT_ENC]),
      .dma_wr_ready       (top_wr_ready[TF_DMA_CLIENT_ENC]),
      .enc_wr_data        (top_wr_data[TF_DMA_CLIENT_ENC*256+:256]),
      .enc_wr_strb        (top_wr_strb[TF_DMA_CLIENT_ENC*32+:32]),
      .enc_wr_last        (top_wr_last[TF_DMA_CLIENT_ENC]),
      .dma_wr_resp_valid  (top_wr_resp_valid[TF_DMA_CLIENT_ENC]),
      .enc_wr_resp_ready  (top_wr_resp_ready[TF_DMA_CLIENT_ENC]),
      .dma_wr_resp_status (top_wr_resp_status[TF_DMA_CLIENT_ENC*2+:2]),
      .end_valid          (top_enc_end_valid),
      .end_ready          (top_enc_end_ready),
      .end_handle         (top_enc_end_handle),
      .end_status         (top_enc_end_status),
      .end_half_iterations(top_enc_end_half_iterations),
      .end_cycles         (top_enc_end_cycles),
      .qm_abort_mask      (top_abort_mask)
  );

  // demap job unit, DMA client 8
  wire         top_dmp_end_valid;
  wire         top_dmp_end_ready;
  wire [  6:0] top_dmp_end_handle;
  wire [  3:0] top_dmp_end_status;
  wire [  4:0] top_dmp_end_half_iterations;
  wire [ 31:0] top_dmp_end_cycles;
  wire         top_job_in_valid;
  wire         top_job_in_ready;
  wire [255:0] top_job_in_symbols;
  wire [  2:0] top_job_in_count;
  wire [  2:0] top_job_in_modulation;
  wire [  1:0] top_job_in_correction;
  wire         top_job_in_last;
  wire         top_job_out_valid;
  wire         top_job_out_ready;
  wire [319:0] top_job_out_llr;
  wire [  5:0] top_job_out_count;
  wire         top_job_out_last;

  tf_dmp_job #(
      .JOB_WIDTH(TF_JOB_WIDTH)
  ) u_dmp_job (
      .clk                (clk),
      .rst_n              (top_unit_rst_n),
      .job_valid          (top_dmp_job_valid),
      .job_ready          (top_dmp_job_ready),
      .job_word           (top_dmp_job_word),
      .unit_busy          (top_dmp_unit_busy),
      .job_in_valid       (top_job_in_valid),
      .job_in_ready       (top_job_in_ready),
      .job_in_symbols     (top_job_in_symbols),
      .job_in_count       (top_job_in_count),
      .job_in_modulation  (top_job_in_modulation),
      .job_in_correction  (top_job_in_correction),
      .job_in_last        (top_job_in_last),
      .job_out_valid      (top_job_out_valid),
      .job_out_ready      (top_job_out_ready),
      .job_out_llr        (top_job_out_llr),
      .job_out_count      (top_job_out_count),
      .job_out_last       (top_job_out_last),
      .dmp_rd_req_valid   (top_rd_req_valid[TF_DMA_CLIENT_DEMAP]),
      .dma_rd_req_ready   (top_rd_req_ready[TF_DMA_CLIENT_DEMAP]),
      .dmp_rd_req_queue   (top_rd_req_queue[TF_DMA_CLIENT_DEMAP*3+:3]),
      .dmp_rd_req_region  (top_rd_req_region[TF_DMA_CLIENT_DEMAP]),
      .dmp_rd_req_addr    (top_rd_req_addr[TF_DMA_CLIENT_DEMAP*40+:40]),
      .dmp_rd_req_beats   (top_rd_req_beats[TF_DMA_CLIENT_DEMAP*12+:12]),
      .dma_rd_valid       (top_rd_valid[TF_DMA_CLIENT_DEMAP]),
      .dmp_rd_ready       (top_rd_ready[TF_DMA_CLIENT_DEMAP]),
      .dma_rd_data        (top_rd_data[TF_DMA_CLIENT_DEMAP*256+:256]),
      .dma_rd_last        (top_rd_last[TF_DMA_CLIENT_DEMAP]),
      .dma_rd_status      (top_rd_status[TF_DMA_CLIENT_DEMAP*2+:2]),
      .dmp_wr_req_valid   (top_wr_req_valid[TF_DMA_CLIENT_DEMAP]),
      .dma_wr_req_ready   (top_wr_req_ready[TF_DMA_CLIENT_DEMAP]),
      .dmp_wr_req_queue   (top_wr_req_queue[TF_DMA_CLIENT_DEMAP*3+:3]),
      .dmp_wr_req_region  (top_wr_req_region[TF_DMA_CLIENT_DEMAP]),
      .dmp_wr_req_addr    (top_wr_req_addr[TF_DMA_CLIENT_DEMAP*40+:40]),
      .dmp_wr_req_beats   (top_wr_req_beats[TF_DMA_CLIENT_DEMAP*12+:12]),
      .dmp_wr_valid       (top_wr_valid[TF_DMA_CLIENT_DEMAP]),
      .dma_wr_ready       (top_wr_ready[TF_DMA_CLIENT_DEMAP]),
      .dmp_wr_data        (top_wr_data[TF_DMA_CLIENT_DEMAP*256+:256]),
      .dmp_wr_strb        (top_wr_strb[TF_DMA_CLIENT_DEMAP*32+:32]),
      .dmp_wr_last        (top_wr_last[TF_DMA_CLIENT_DEMAP]),
      .dma_wr_resp_valid  (top_wr_resp_valid[TF_DMA_CLIENT_DEMAP]),
      .dmp_wr_resp_ready  (top_wr_resp_ready[TF_DMA_CLIENT_DEMAP]),
      .dma_wr_resp_status (top_wr_resp_status[TF_DMA_CLIENT_DEMAP*2+:2]),
      .end_valid          (top_dmp_end_valid),
      .end_ready          (top_dmp_end_ready),
      .end_handle         (top_dmp_end_handle),
      .end_status         (top_dmp_end_status),
      .end_half_iterations(top_dmp_end_half_iterations),
      .end_cycles         (top_dmp_end_cycles),
      .qm_abort_mask      (top_abort_mask)
  );

  // shared demapper, load path first
  wire         top_dmp_in_valid;
  wire         top_dmp_in_ready;
  wire [255:0] top_dmp_in_symbols;
  wire [  2:0] top_dmp_in_count;
  wire [  2:0] top_dmp_in_modulation;
  wire [  1:0] top_dmp_in_correction;
  wire         top_dmp_in_owner;
  wire         top_dmp_in_last;
  wire         top_dmp_out_valid;
  wire         top_dmp_out_ready;
  wire [319:0] top_dmp_out_llr;
  wire [  5:0] top_dmp_out_count;
  wire         top_dmp_out_owner;
  wire         top_dmp_out_last;

  tf_dmp_arb u_dmp_arb (
      .clk               (clk),
      .rst_n             (top_unit_rst_n),
      .load_in_valid     (top_rr_dmp_in_valid),
      .load_in_ready     (top_rr_dmp_in_ready),
      .load_in_symbols   (top_rr_dmp_in_symbols),
      .load_in_count     (top_rr_dmp_in_count),
      .load_in_modulation(top_rr_dmp_in_modulation),
      .load_in_correction(top_rr_dmp_in_correction),
      .load_in_last      (top_rr_dmp_in_last),
      .load_out_valid    (top_rr_dmp_out_valid),
      .load_out_ready    (top_rr_dmp_out_ready),
      .load_out_llr      (top_rr_dmp_out_llr),
      .load_out_count    (top_rr_dmp_out_count),
      .load_out_last     (top_rr_dmp_out_last),
      .job_in_valid      (top_job_in_valid),
      .job_in_ready      (top_job_in_ready),
      .job_in_symbols    (top_job_in_symbols),
      .job_in_count      (top_job_in_count),
      .job_in_modulation (top_job_in_modulation),
      .job_in_correction (top_job_in_correction),
      .job_in_last       (top_job_in_last),
      .job_out_valid     (top_job_out_valid),
      .job_out_ready     (top_job_out_ready),
      .job_out_llr       (top_job_out_llr),
      .job_out_count     (top_job_out_count),
      .job_out_last      (top_job_out_last),
      .dmp_in_valid      (top_dmp_in_valid),
      .dmp_in_ready      (top_dmp_in_ready),
      .dmp_in_symbols    (top_dmp_in_symbols),
      .dmp_in_count      (top_dmp_in_count),
      .dmp_in_modulation (top_dmp_in_modulation),
      .dmp_in_correction (top_dmp_in_correction),
      .dmp_in_owner      (top_dmp_in_owner),
      .dmp_in_last       (top_dmp_in_last),
      .dmp_out_valid     (top_dmp_out_valid),
      .dmp_out_ready     (top_dmp_out_ready),
      .dmp_out_llr       (top_dmp_out_llr),
      .dmp_out_count     (top_dmp_out_count),
      .dmp_out_owner     (top_dmp_out_owner),
      .dmp_out_last      (top_dmp_out_last)
  );

  tf_dmp u_dmp (
      .clk          (clk),
      .rst_n        (top_unit_rst_n),
      .in_valid     (top_dmp_in_valid),
      .in_ready     (top_dmp_in_ready),
      .in_symbols   (top_dmp_in_symbols),
      .in_count     (top_dmp_in_count),
      .in_modulation(top_dmp_in_modulation),
      .in_correction(top_dmp_in_correction),
      .in_owner     (top_dmp_in_owner),
      .in_last      (top_dmp_in_last),
      .out_valid    (top_dmp_out_valid),
      .out_ready    (top_dmp_out_ready),
      .out_llr      (top_dmp_out_llr),
      .out_count    (top_dmp_out_count),
      .out_owner    (top_dmp_out_owner),
      .out_last     (top_dmp_out_last)
  );

  // end reports
  tf_end_merge #(
      .SOURCES(3)
  ) u_end_merge (
      .clk(clk),
      .rst_n(top_unit_rst_n),
      .src_end_valid({top_dmp_end_valid, top_enc_end_valid, top_out_end_valid}),
      .src_end_ready({top_dmp_end_ready, top_enc_end_ready, top_out_end_ready}),
      .src_end_handle({top_dmp_end_handle, top_enc_end_handle, top_out_end_handle}),
      .src_end_status({top_dmp_end_status, top_enc_end_status, top_out_end_status}),
      .src_end_half_iterations({
        top_dmp_end_half_iterations, top_enc_end_half_iterations, top_out_end_half_iterations
      }),
      .src_end_cycles({top_dmp_end_cycles, top_enc_end_cycles, top_out_end_cycles}),
      .end_valid(top_end_valid),
      .end_ready(top_end_ready),
      .end_handle(top_end_handle),
      .end_status(top_end_status),
      .end_half_iterations(top_end_half_iterations),
      .end_cycles(top_end_cycles)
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
