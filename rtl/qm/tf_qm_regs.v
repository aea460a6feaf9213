// Global registers, address decode, read pipeline and soft reset sequencer of
// tf_qm, while each queue keeps its registers in a tf_qm_queue. A read takes
// two cycles, and in the second we add the counter value and latch the HI half
// of a counter. The sequencer is on the block reset because it drives the unit
// reset. It aborts all queues, closes the slave once they are idle and pulses
// the unit reset when the slave holds no transfer.
module tf_qm_regs (
    input clk,
    input rst_n,
    input unit_rst_n,

    output        regs_open,
    input         axil_busy,
    input         reg_write,
    input  [15:2] reg_write_addr,
    input  [31:0] reg_write_data,
    input  [ 3:0] reg_write_strb,
    output        reg_write_error,
    input         reg_read,
    input  [15:2] reg_read_addr,
    output [31:0] reg_read_data,

    output [ 2:0] stat_queue,
    output [ 1:0] stat_select,
    input  [63:0] stat_value,

    input [8*12-1:0] fetch_desc_head,
    input [8*12-1:0] cpl_tail,
    input [ 8*4-1:0] queue_jobs,
    input [     7:0] queue_active,
    input [     7:0] dma_queue_busy,

    input       fetch_error_valid,
    input [2:0] fetch_error_queue,
    input [1:0] fetch_error_cause,
    input       cpl_error_valid,
    input [2:0] cpl_error_queue,
    input [1:0] cpl_error_cause,
    input       cpl_done_valid,
    input [2:0] cpl_done_queue,

    output [7:0] qm_fetch_enable,
    output [7:0] qm_pointer_clear,
    output [7:0] qm_abort_mask,
    output [7:0] qm_queue_reset_done,
    output       qm_unit_reset,
    output [7:0] irq,

    output [ 8*34-1:0] qm_desc_base,
    output [  8*4-1:0] qm_desc_size,
    output [ 8*12-1:0] qm_desc_tail,
    output [ 8*35-1:0] qm_cpl_base,
    output [  8*4-1:0] qm_cpl_size,
    output [ 8*12-1:0] qm_cpl_head,
    output [ 8*40-1:0] qm_window_base,
    output [ 8*40-1:0] qm_window_limit,
    output [ 8*40-1:0] qm_harq_base,
    output [ 8*40-1:0] qm_harq_limit,
    output [8*225-1:0] qm_settings,
    output [  8*8-1:0] qm_weight,
    output [  8*4-1:0] qm_inflight_cap,
    output [    8-1:0] qm_latency_class,
    output [     15:0] qm_drr_quantum,
    output [      7:0] qm_half_iteration_cost,
    output [     15:0] qm_correction_clamp
);

  `include "tf_defs.vh"

  localparam [31:0] CONFIG_VALUE = {4'd0, 12'd1120, 4'd0, 4'd8, 4'd8, 4'd4};

  // bit 1 set while the slave is closed
  localparam [1:0] SOFT_IDLE = 2'd0;
  localparam [1:0] SOFT_ABORT = 2'd1;
  localparam [1:0] SOFT_CLOSE = 2'd2;
  localparam [1:0] SOFT_WAIT = 2'd3;

  // The unit reset is asserted in the pulse cycle and released through the two
  // stages of tf_rst_sync in tf_top. We count down from 2 after the pulse, so
  // busy falls in the first cycle that unit_rst_n is high. A change of that
  // synchronizer must be matched here.
  localparam [1:0] SOFT_WAIT_CYCLES = 2'd2;

  `include "tf_reg_merge.vh"

  // address decode
  wire [3:0] qm_wr_page = reg_write_addr[15:12];
  wire [11:0] qm_wr_offset = {reg_write_addr[11:2], 2'b00};
  wire qm_wr_global = (qm_wr_page == 4'd0) && (qm_wr_offset[11:8] == 4'd0);
  wire        qm_wr_priv_queue = (qm_wr_page == 4'd0) && (qm_wr_offset[11:8] != 4'd0) &&
      (qm_wr_offset[11:8] <= 4'd8);
  wire qm_wr_tenant = (qm_wr_page != 4'd0) && (qm_wr_page <= 4'd8);
  wire [2:0] qm_wr_priv_index = qm_wr_offset[10:8] - 3'd1;
  wire [2:0] qm_wr_tenant_index = qm_wr_page[2:0] - 3'd1;

  // a queue settles after two idle cycles
  wire [7:0] qm_queue_idle = ~queue_active & ~dma_queue_busy;
  reg [7:0] qm_queue_idle_seen;
  wire [7:0] qm_queue_settled = qm_queue_idle & qm_queue_idle_seen;

  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      qm_queue_idle_seen <= 8'hFF;
    end else begin
      qm_queue_idle_seen <= qm_queue_idle;
    end
  end

  // soft reset sequencer, on the block reset
  reg [1:0] qm_soft_state;
  reg [1:0] qm_soft_count;
  reg qm_unit_reset_pulse;
  wire qm_soft_busy = (qm_soft_state != SOFT_IDLE);
  wire qm_soft_abort = (qm_soft_state == SOFT_ABORT);
  wire qm_ctrl_write = reg_write && qm_wr_global && (qm_wr_offset == TF_REG_CTRL);
  wire qm_soft_start = qm_ctrl_write && reg_write_strb[0] && reg_write_data[0] && !qm_soft_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_soft_state       <= SOFT_IDLE;
      qm_soft_count       <= 2'd0;
      qm_unit_reset_pulse <= 1'b0;
    end else begin
      qm_unit_reset_pulse <= 1'b0;
      case (qm_soft_state)
        SOFT_IDLE: begin
          if (qm_soft_start) begin
            qm_soft_state <= SOFT_ABORT;
          end
        end
        SOFT_ABORT: begin
          if (&qm_queue_settled) begin
            qm_soft_state <= SOFT_CLOSE;
          end
        end
        SOFT_CLOSE: begin
          if (&qm_queue_settled && !axil_busy) begin
            qm_soft_state       <= SOFT_WAIT;
            qm_soft_count       <= SOFT_WAIT_CYCLES;
            qm_unit_reset_pulse <= 1'b1;
          end
        end
        default: begin
          if (qm_soft_count == 2'd0) begin
            qm_soft_state <= SOFT_IDLE;
          end else begin
            qm_soft_count <= qm_soft_count - 2'd1;
          end
        end
      endcase
    end
  end

  assign qm_unit_reset = qm_unit_reset_pulse;
  assign regs_open     = !qm_soft_state[1];

  // global registers
  reg [15:0] qm_drr_quantum_q;
  reg [7:0] qm_half_iter_cost_q;
  reg [15:0] qm_correction_clamp_q;

  wire qm_wr_error_global = qm_soft_busy && !(qm_wr_global && (qm_wr_offset == TF_REG_CTRL));

  wire [15:0] qm_next_drr_quantum = merge_half(qm_drr_quantum_q, reg_write_data, reg_write_strb);
  wire [7:0] qm_next_half_iter_cost = merge_byte(
      qm_half_iter_cost_q, reg_write_data, reg_write_strb
  );
  wire [15:0] qm_next_correction_clamp = merge_half(
      qm_correction_clamp_q, reg_write_data, reg_write_strb
  );

  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      qm_drr_quantum_q      <= 16'd64;
      qm_half_iter_cost_q   <= TF_HALF_ITER_COST_RESET;
      qm_correction_clamp_q <= 16'd4096;
    end else if (reg_write && qm_wr_global && !qm_soft_busy) begin
      case (qm_wr_offset)
        TF_REG_DRR_QUANTUM: qm_drr_quantum_q <= qm_next_drr_quantum;
        TF_REG_HALF_ITER_COST: qm_half_iter_cost_q <= qm_next_half_iter_cost;
        TF_REG_CORRECTION_CLAMP: qm_correction_clamp_q <= qm_next_correction_clamp;
        default: ;
      endcase
    end
  end

  assign qm_drr_quantum         = qm_drr_quantum_q;
  assign qm_half_iteration_cost = qm_half_iter_cost_q;
  assign qm_correction_clamp    = qm_correction_clamp_q;

  // per-queue registers
  wire [ 7:0] qm_wr_error_queue;

  wire [31:0] qm_priv_read      [0:7];
  wire [31:0] qm_tenant_read    [0:7];

  wire [ 2:0] qm_rd_page_index;
  wire [11:0] qm_rd_offset;

  genvar q;
  generate
    for (q = 0; q < 8; q = q + 1) begin : g_queue
      localparam [2:0] QUEUE = q;

      tf_qm_queue u_queue (
          .clk                (clk),
          .unit_rst_n         (unit_rst_n),
          .priv_hit           (reg_write && qm_wr_priv_queue && (qm_wr_priv_index == QUEUE)),
          .tenant_hit         (reg_write && qm_wr_tenant && (qm_wr_tenant_index == QUEUE)),
          .write_offset       (qm_wr_offset),
          .reg_write_data     (reg_write_data),
          .reg_write_strb     (reg_write_strb),
          .qm_write_error     (qm_wr_error_queue[q]),
          .soft_busy          (qm_soft_busy),
          .soft_abort         (qm_soft_abort),
          .queue_idle         (qm_queue_idle[q]),
          .queue_settled      (qm_queue_settled[q]),
          .fetch_error_hit    (fetch_error_valid && (fetch_error_queue == QUEUE)),
          .fetch_error_cause  (fetch_error_cause),
          .cpl_error_hit      (cpl_error_valid && (cpl_error_queue == QUEUE)),
          .cpl_error_cause    (cpl_error_cause),
          .cpl_done_hit       (cpl_done_valid && (cpl_done_queue == QUEUE)),
          .read_offset        (qm_rd_offset),
          .desc_head          (fetch_desc_head[12*q+:12]),
          .cpl_tail           (cpl_tail[12*q+:12]),
          .jobs               (queue_jobs[4*q+:4]),
          .qm_priv_read       (qm_priv_read[q]),
          .qm_tenant_read     (qm_tenant_read[q]),
          .qm_fetch_enable    (qm_fetch_enable[q]),
          .qm_pointer_clear   (qm_pointer_clear[q]),
          .qm_abort_mask      (qm_abort_mask[q]),
          .qm_queue_reset_done(qm_queue_reset_done[q]),
          .irq                (irq[q]),
          .qm_desc_base       (qm_desc_base[34*q+:34]),
          .qm_desc_size       (qm_desc_size[4*q+:4]),
          .qm_desc_tail       (qm_desc_tail[12*q+:12]),
          .qm_cpl_base        (qm_cpl_base[35*q+:35]),
          .qm_cpl_size        (qm_cpl_size[4*q+:4]),
          .qm_cpl_head        (qm_cpl_head[12*q+:12]),
          .qm_window_base     (qm_window_base[40*q+:40]),
          .qm_window_limit    (qm_window_limit[40*q+:40]),
          .qm_harq_base       (qm_harq_base[40*q+:40]),
          .qm_harq_limit      (qm_harq_limit[40*q+:40]),
          .qm_settings        (qm_settings[225*q+:225]),
          .qm_weight          (qm_weight[8*q+:8]),
          .qm_inflight_cap    (qm_inflight_cap[4*q+:4]),
          .qm_latency_class   (qm_latency_class[q])
      );
    end
  endgenerate

  assign reg_write_error = qm_wr_error_global || (|qm_wr_error_queue);

  // read pipeline
  wire [3:0] qm_rd_page = reg_read_addr[15:12];
  wire qm_rd_global = (qm_rd_page == 4'd0) && (qm_rd_offset[11:8] == 4'd0);
  wire        qm_rd_priv_queue = (qm_rd_page == 4'd0) && (qm_rd_offset[11:8] != 4'd0) &&
      (qm_rd_offset[11:8] <= 4'd8);
  wire qm_rd_tenant = (qm_rd_page != 4'd0) && (qm_rd_page <= 4'd8);
  wire        qm_rd_stat = qm_rd_tenant && (qm_rd_offset >= TF_TQ_STAT_JOBS_LO) &&
      (qm_rd_offset <= TF_TQ_STAT_CYCLES_HI);
  wire [2:0] qm_rd_priv_index = qm_rd_offset[10:8] - 3'd1;

  assign qm_rd_offset     = {reg_read_addr[11:2], 2'b00};
  assign qm_rd_page_index = qm_rd_page[2:0] - 3'd1;

  reg [31:0] qm_rd_global_value;

  always @(*) begin
    qm_rd_global_value = 32'd0;
    case (qm_rd_offset)
      TF_REG_ID: qm_rd_global_value = TF_ID_VALUE;
      TF_REG_CONFIG: qm_rd_global_value = CONFIG_VALUE;
      TF_REG_CTRL: qm_rd_global_value = {31'd0, qm_soft_busy};
      TF_REG_STATUS: qm_rd_global_value = {31'd0, qm_soft_busy};
      TF_REG_DRR_QUANTUM: qm_rd_global_value = {16'd0, qm_drr_quantum_q};
      TF_REG_HALF_ITER_COST: qm_rd_global_value = {24'd0, qm_half_iter_cost_q};
      TF_REG_CORRECTION_CLAMP: qm_rd_global_value = {16'd0, qm_correction_clamp_q};
      default: ;
    endcase
  end

  reg        qm_rd_valid_s1;
  reg [31:0] qm_rd_value_s1;
  reg        qm_rd_stat_s1;
  reg        qm_rd_high_s1;
  reg [ 4:0] qm_rd_counter_s1;
  reg [31:0] qm_rd_value_s2;
  reg [31:0] qm_stat_high     [0:31];

  assign stat_queue  = qm_rd_page_index;
  assign stat_select = qm_rd_offset[4:3];

  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      qm_rd_valid_s1   <= 1'b0;
      qm_rd_value_s1   <= 32'd0;
      qm_rd_stat_s1    <= 1'b0;
      qm_rd_high_s1    <= 1'b0;
      qm_rd_counter_s1 <= 5'd0;
    end else begin
      qm_rd_valid_s1 <= reg_read;
      if (reg_read) begin
        qm_rd_stat_s1    <= qm_rd_stat;
        qm_rd_high_s1    <= qm_rd_offset[2];
        qm_rd_counter_s1 <= {qm_rd_page_index, qm_rd_offset[4:3]};
        if (qm_rd_global) begin
          qm_rd_value_s1 <= qm_rd_global_value;
        end else if (qm_rd_priv_queue) begin
          qm_rd_value_s1 <= qm_priv_read[qm_rd_priv_index];
        end else if (qm_rd_tenant) begin
          qm_rd_value_s1 <= qm_tenant_read[qm_rd_page_index];
        end else begin
          qm_rd_value_s1 <= 32'd0;
        end
      end
    end
  end

  // HI halves latched by LO reads
  always @(posedge clk or negedge unit_rst_n) begin : p_stat_high
    integer counter;
    if (!unit_rst_n) begin
      qm_rd_value_s2 <= 32'd0;
      for (counter = 0; counter < 32; counter = counter + 1) begin
        qm_stat_high[counter] <= 32'd0;
      end
    end else begin
      for (counter = 0; counter < 32; counter = counter + 1) begin
        if (qm_queue_reset_done[counter[4:2]]) begin
          qm_stat_high[counter] <= 32'd0;
        end
      end
      if (qm_rd_valid_s1) begin
        if (!qm_rd_stat_s1) begin
          qm_rd_value_s2 <= qm_rd_value_s1;
        end else if (qm_rd_high_s1) begin
          qm_rd_value_s2 <= qm_stat_high[qm_rd_counter_s1];
        end else begin
          qm_rd_value_s2 <= stat_value[31:0];
          qm_stat_high[qm_rd_counter_s1] <= stat_value[63:32];
        end
      end
    end
  end

  assign reg_read_data = qm_rd_value_s2;

endmodule
