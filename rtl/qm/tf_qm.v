// Queue manager. We take register accesses through the AXI4-Lite slave, keep
// the queue heads that the scheduler reads, and fetch descriptors and write
// completions through DMA client 0. Everything but the slave and the soft
// reset sequencer runs on unit_rst_n, so the slave keeps its pending responses
// through a soft reset.
module tf_qm #(
    parameter JOB_WIDTH = 744
) (
    input clk,
    input rst_n,
    input unit_rst_n,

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
    output [ 7:0] irq,

    output         qm_rd_req_valid,
    input          dma_rd_req_ready,
    output [  2:0] qm_rd_req_queue,
    output         qm_rd_req_region,
    output [ 39:0] qm_rd_req_addr,
    output [ 11:0] qm_rd_req_beats,
    input          dma_rd_valid,
    output         qm_rd_ready,
    input  [255:0] dma_rd_data,
    input          dma_rd_last,
    input  [  1:0] dma_rd_status,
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

    output [8*40-1:0] qm_window_base,
    output [8*40-1:0] qm_window_limit,
    output [8*40-1:0] qm_harq_base,
    output [8*40-1:0] qm_harq_limit,
    input  [     7:0] dma_queue_busy,

    output [            7:0] qm_head_valid,
    output [8*JOB_WIDTH-1:0] qm_head_job,
    input  [            7:0] sch_head_pop,
    input                    sch_return_valid,
    output                   sch_return_ready,
    input  [  JOB_WIDTH-1:0] sch_return_job,

    input         end_valid,
    output        end_ready,
    input  [ 6:0] end_handle,
    input  [ 3:0] end_status,
    input  [ 4:0] end_half_iterations,
    input  [31:0] end_cycles,
    output [ 7:0] qm_abort_mask,

    output [ 2:0] stat_queue,
    output [ 1:0] stat_select,
    input  [63:0] stat_value,
    output [ 7:0] qm_stat_clear,
    output [ 7:0] qm_table_clear,
    output        qm_unit_reset,

    output [8*8-1:0] qm_weight,
    output [8*4-1:0] qm_inflight_cap,
    output [    7:0] qm_latency_class,
    output [   15:0] qm_drr_quantum,
    output [    7:0] qm_half_iteration_cost,
    output [   15:0] qm_correction_clamp
);

  `include "tf_defs.vh"

  localparam FIFO_DEPTH = 4;

  // no transfer until out of reset
  reg qm_unit_alive;

  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      qm_unit_alive <= 1'b0;
    end else begin
      qm_unit_alive <= 1'b1;
    end
  end

  // register port
  wire        qm_reg_write;
  wire [15:2] qm_reg_write_addr;
  wire [31:0] qm_reg_write_data;
  wire [ 3:0] qm_reg_write_strb;
  wire        qm_reg_write_error;
  wire        qm_reg_read;
  wire [15:2] qm_reg_read_addr;
  wire [31:0] qm_reg_read_data;
  wire        qm_regs_open;
  wire        qm_axil_busy;

  tf_qm_axil u_axil (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs_ready     (qm_unit_alive),
      .regs_open      (qm_regs_open),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (s_axil_arprot),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .reg_write      (qm_reg_write),
      .reg_write_addr (qm_reg_write_addr),
      .reg_write_data (qm_reg_write_data),
      .reg_write_strb (qm_reg_write_strb),
      .reg_write_error(qm_reg_write_error),
      .reg_read       (qm_reg_read),
      .reg_read_addr  (qm_reg_read_addr),
      .reg_read_data  (qm_reg_read_data),
      .axil_busy      (qm_axil_busy)
  );

  // queue state between the units
  wire [ 8*12-1:0] qm_desc_head;
  wire [ 8*12-1:0] qm_cpl_tail;
  wire [  8*4-1:0] qm_in_flight;
  wire [      7:0] qm_fetch_active;
  wire             qm_fetch_error_valid;
  wire [      2:0] qm_fetch_error_queue;
  wire [      1:0] qm_fetch_error_cause;
  wire             qm_cpl_error_valid;
  wire [      2:0] qm_cpl_error_queue;
  wire [      1:0] qm_cpl_error_cause;
  wire             qm_cpl_done_valid;
  wire [      2:0] qm_cpl_done_queue;
  wire [      7:0] qm_fetch_enable;
  wire [      7:0] qm_pointer_clear;
  wire [      7:0] qm_queue_reset_done;
  wire [ 8*34-1:0] qm_desc_base;
  wire [  8*4-1:0] qm_desc_size;
  wire [ 8*12-1:0] qm_desc_tail;
  wire [ 8*35-1:0] qm_cpl_base;
  wire [  8*4-1:0] qm_cpl_size;
  wire [ 8*12-1:0] qm_cpl_head;
  wire [8*225-1:0] qm_settings;
  wire [  8*3-1:0] qm_fifo_free;

  tf_qm_regs u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .unit_rst_n            (unit_rst_n),
      .regs_open             (qm_regs_open),
      .axil_busy             (qm_axil_busy),
      .reg_write             (qm_reg_write),
      .reg_write_addr        (qm_reg_write_addr),
      .reg_write_data        (qm_reg_write_data),
      .reg_write_strb        (qm_reg_write_strb),
      .reg_write_error       (qm_reg_write_error),
      .reg_read              (qm_reg_read),
      .reg_read_addr         (qm_reg_read_addr),
      .reg_read_data         (qm_reg_read_data),
      .stat_queue            (stat_queue),
      .stat_select           (stat_select),
      .stat_value            (stat_value),
      .fetch_desc_head       (qm_desc_head),
      .cpl_tail              (qm_cpl_tail),
      .queue_jobs            (qm_in_flight),
      .queue_active          (qm_fetch_active),
      .dma_queue_busy        (dma_queue_busy),
      .fetch_error_valid     (qm_fetch_error_valid),
      .fetch_error_queue     (qm_fetch_error_queue),
      .fetch_error_cause     (qm_fetch_error_cause),
      .cpl_error_valid       (qm_cpl_error_valid),
      .cpl_error_queue       (qm_cpl_error_queue),
      .cpl_error_cause       (qm_cpl_error_cause),
      .cpl_done_valid        (qm_cpl_done_valid),
      .cpl_done_queue        (qm_cpl_done_queue),
      .qm_fetch_enable       (qm_fetch_enable),
      .qm_pointer_clear      (qm_pointer_clear),
      .qm_abort_mask         (qm_abort_mask),
      .qm_queue_reset_done   (qm_queue_reset_done),
      .qm_unit_reset         (qm_unit_reset),
      .irq                   (irq),
      .qm_desc_base          (qm_desc_base),
      .qm_desc_size          (qm_desc_size),
      .qm_desc_tail          (qm_desc_tail),
      .qm_cpl_base           (qm_cpl_base),
      .qm_cpl_size           (qm_cpl_size),
      .qm_cpl_head           (qm_cpl_head),
      .qm_window_base        (qm_window_base),
      .qm_window_limit       (qm_window_limit),
      .qm_harq_base          (qm_harq_base),
      .qm_harq_limit         (qm_harq_limit),
      .qm_settings           (qm_settings),
      .qm_weight             (qm_weight),
      .qm_inflight_cap       (qm_inflight_cap),
      .qm_latency_class      (qm_latency_class),
      .qm_drr_quantum        (qm_drr_quantum),
      .qm_half_iteration_cost(qm_half_iteration_cost),
      .qm_correction_clamp   (qm_correction_clamp)
  );

  assign qm_stat_clear  = qm_queue_reset_done;
  assign qm_table_clear = qm_queue_reset_done;

  // fetch and checks
  wire         qm_free_a_valid;
  wire [  6:0] qm_free_a_handle;
  wire         qm_free_b_valid;
  wire [  6:0] qm_free_b_handle;
  wire         qm_table_write_valid;
  wire [  6:0] qm_table_write_handle;
  wire [ 43:0] qm_table_write_data;
  wire         qm_job_valid;
  wire         qm_job_bad;
  wire [  6:0] qm_job_handle;
  wire [511:0] qm_job_desc;
  wire         qm_bad_ready;

  tf_qm_fetch u_fetch (
      .clk               (clk),
      .rst_n             (unit_rst_n),
      .qm_fetch_enable   (qm_fetch_enable),
      .qm_pointer_clear  (qm_pointer_clear),
      .qm_desc_base      (qm_desc_base),
      .qm_desc_size      (qm_desc_size),
      .qm_desc_tail      (qm_desc_tail),
      .qm_cpl_size       (qm_cpl_size),
      .qm_cpl_head       (qm_cpl_head),
      .cpl_tail          (qm_cpl_tail),
      .head_fifo_free    (qm_fifo_free),
      .qm_rd_req_valid   (qm_rd_req_valid),
      .dma_rd_req_ready  (dma_rd_req_ready),
      .qm_rd_req_queue   (qm_rd_req_queue),
      .qm_rd_req_region  (qm_rd_req_region),
      .qm_rd_req_addr    (qm_rd_req_addr),
      .qm_rd_req_beats   (qm_rd_req_beats),
      .dma_rd_valid      (dma_rd_valid),
      .qm_rd_ready       (qm_rd_ready),
      .dma_rd_data       (dma_rd_data),
      .dma_rd_last       (dma_rd_last),
      .dma_rd_status     (dma_rd_status),
      .free_a_valid      (qm_free_a_valid),
      .free_a_handle     (qm_free_a_handle),
      .free_b_valid      (qm_free_b_valid),
      .free_b_handle     (qm_free_b_handle),
      .fetch_desc_head   (qm_desc_head),
      .fetch_active      (qm_fetch_active),
      .fetch_jobs        (qm_in_flight),
      .fetch_error_valid (qm_fetch_error_valid),
      .fetch_error_queue (qm_fetch_error_queue),
      .fetch_error_cause (qm_fetch_error_cause),
      .table_write_valid (qm_table_write_valid),
      .table_write_handle(qm_table_write_handle),
      .table_write_data  (qm_table_write_data),
      .job_valid         (qm_job_valid),
      .job_bad           (qm_job_bad),
      .job_handle        (qm_job_handle),
      .job_desc          (qm_job_desc),
      .bad_ready         (qm_bad_ready)
  );

  // queue heads
  wire       qm_abort_valid;
  wire [6:0] qm_abort_handle;
  wire       qm_abort_ready;

  tf_qm_head #(
      .FIFO_DEPTH(FIFO_DEPTH),
      .JOB_WIDTH (JOB_WIDTH)
  ) u_head (
      .clk             (clk),
      .rst_n           (unit_rst_n),
      .push_valid      (qm_job_valid && !qm_job_bad),
      .push_handle     (qm_job_handle),
      .push_desc       (qm_job_desc),
      .qm_settings     (qm_settings),
      .qm_abort_mask   (qm_abort_mask),
      .qm_head_valid   (qm_head_valid),
      .qm_head_job     (qm_head_job),
      .sch_head_pop    (sch_head_pop),
      .sch_return_valid(sch_return_valid),
      .sch_return_ready(sch_return_ready),
      .sch_return_job  (sch_return_job),
      .head_fifo_free  (qm_fifo_free),
      .abort_valid     (qm_abort_valid),
      .abort_handle    (qm_abort_handle),
      .abort_ready     (qm_abort_ready)
  );

  // completions
  tf_qm_cpl u_cpl (
      .clk                (clk),
      .rst_n              (unit_rst_n),
      .bad_valid          (qm_job_valid && qm_job_bad),
      .bad_ready          (qm_bad_ready),
      .bad_handle         (qm_job_handle),
      .end_valid          (end_valid),
      .end_ready          (end_ready),
      .end_handle         (end_handle),
      .end_status         (end_status),
      .end_half_iterations(end_half_iterations),
      .end_cycles         (end_cycles),
      .abort_valid        (qm_abort_valid),
      .abort_ready        (qm_abort_ready),
      .abort_handle       (qm_abort_handle),
      .table_write_valid  (qm_table_write_valid),
      .table_write_handle (qm_table_write_handle),
      .table_write_data   (qm_table_write_data),
      .qm_cpl_base        (qm_cpl_base),
      .qm_cpl_size        (qm_cpl_size),
      .qm_pointer_clear   (qm_pointer_clear),
      .qm_queue_reset_done(qm_queue_reset_done),
      .qm_wr_req_valid    (qm_wr_req_valid),
      .dma_wr_req_ready   (dma_wr_req_ready),
      .qm_wr_req_queue    (qm_wr_req_queue),
      .qm_wr_req_region   (qm_wr_req_region),
      .qm_wr_req_addr     (qm_wr_req_addr),
      .qm_wr_req_beats    (qm_wr_req_beats),
      .qm_wr_valid        (qm_wr_valid),
      .dma_wr_ready       (dma_wr_ready),
      .qm_wr_data         (qm_wr_data),
      .qm_wr_strb         (qm_wr_strb),
      .qm_wr_last         (qm_wr_last),
      .dma_wr_resp_valid  (dma_wr_resp_valid),
      .qm_wr_resp_ready   (qm_wr_resp_ready),
      .dma_wr_resp_status (dma_wr_resp_status),
      .cpl_tail           (qm_cpl_tail),
      .free_a_valid       (qm_free_a_valid),
      .free_a_handle      (qm_free_a_handle),
      .free_b_valid       (qm_free_b_valid),
      .free_b_handle      (qm_free_b_handle),
      .cpl_done_valid     (qm_cpl_done_valid),
      .cpl_done_queue     (qm_cpl_done_queue),
      .cpl_error_valid    (qm_cpl_error_valid),
      .cpl_error_queue    (qm_cpl_error_queue),
      .cpl_error_cause    (qm_cpl_error_cause)
  );

endmodule
