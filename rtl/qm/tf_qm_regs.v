// Register file of the privileged page and the eight tenant pages, with the
// queue control state (enable, drain, reset, error, interrupts) and the
// soft reset sequencer. Writes are decoded and applied in the cycle of
// reg_write. Reads take two cycles: the first selects the register, the
// second adds the statistics value and latches the HI half of a counter.
// The sequencer sits on the block reset because it drives the unit reset
// that clears everything else here.
module tf_qm_regs (
    input clk,
    input rst_n,
    input unit_rst_n,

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

  localparam [1:0] SOFT_IDLE = 2'd0;
  localparam [1:0] SOFT_ABORT = 2'd1;
  localparam [1:0] SOFT_PULSE = 2'd2;
  localparam [1:0] SOFT_WAIT = 2'd3;

  localparam [2:0] SOFT_WAIT_CYCLES = 3'd5;

  // byte strobe merge, the narrow helpers keep their field of the word
  /* verilator lint_off UNUSEDSIGNAL */
  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    integer byte_index;
    begin
      merge = old_value;
      for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
        merge[8*byte_index+:8] = strobe[byte_index] ? new_value[8*byte_index+:8] :
            old_value[8*byte_index+:8];
      end
    end
  endfunction

  function [26:0] merge_addr;
    input [26:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    reg [31:0] word;
    begin
      word = merge({old_value, 5'd0}, new_value, strobe);
      merge_addr = word[31:5];
    end
  endfunction

  function [25:0] merge_ring_addr;
    input [25:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    reg [31:0] word;
    begin
      word = merge({old_value, 6'd0}, new_value, strobe);
      merge_ring_addr = word[31:6];
    end
  endfunction

  function [23:0] merge_low;
    input [23:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    reg [31:0] word;
    begin
      word = merge({8'd0, old_value}, new_value, strobe);
      merge_low = word[23:0];
    end
  endfunction

  function [15:0] merge_half;
    input [15:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    reg [31:0] word;
    begin
      word = merge({16'd0, old_value}, new_value, strobe);
      merge_half = word[15:0];
    end
  endfunction

  function [11:0] merge_index;
    input [11:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    reg [31:0] word;
    begin
      word = merge({20'd0, old_value}, new_value, strobe);
      merge_index = word[11:0];
    end
  endfunction

  function [7:0] merge_byte;
    input [7:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    begin
      merge_byte = strobe[0] ? new_value[7:0] : old_value;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [11:0] ring_mask;
    input [3:0] size;
    begin
      ring_mask = (size >= 4'd12) ? 12'hFFF : ((12'd1 << size) - 12'd1);
    end
  endfunction

  // address decode
  wire [3:0] qm_wr_page = reg_write_addr[15:12];
  wire [11:0] qm_wr_offset = {reg_write_addr[11:2], 2'b00};
  wire qm_wr_global = (qm_wr_page == 4'd0) && (qm_wr_offset[11:8] == 4'd0);
  wire        qm_wr_priv_queue = (qm_wr_page == 4'd0) && (qm_wr_offset[11:8] != 4'd0) &&
      (qm_wr_offset[11:8] <= 4'd8);
  wire qm_wr_tenant = (qm_wr_page != 4'd0) && (qm_wr_page <= 4'd8);
  wire [2:0] qm_wr_priv_index = qm_wr_offset[10:8] - 3'd1;
  wire [2:0] qm_wr_tenant_index = qm_wr_page[2:0] - 3'd1;
  wire [2:0] qm_wr_set = reg_write_strb[0] ? reg_write_data[2:0] : 3'd0;

  // soft reset sequencer, on the block reset
  reg [1:0] qm_soft_state;
  reg [2:0] qm_soft_count;
  reg qm_unit_reset_pulse;
  wire qm_soft_busy = (qm_soft_state != SOFT_IDLE);
  wire qm_soft_abort = (qm_soft_state == SOFT_ABORT);
  wire qm_ctrl_write = reg_write && qm_wr_global && (qm_wr_offset == TF_REG_CTRL);
  wire qm_soft_start = qm_ctrl_write && qm_wr_set[0] && !qm_soft_busy;

  wire [7:0] qm_queue_idle = ~queue_active & ~dma_queue_busy;
  reg [7:0] qm_queue_idle_seen;
  wire [7:0] qm_queue_settled = qm_queue_idle & qm_queue_idle_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_soft_state       <= SOFT_IDLE;
      qm_soft_count       <= 3'd0;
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
            qm_soft_state       <= SOFT_PULSE;
            qm_unit_reset_pulse <= 1'b1;
          end
        end
        SOFT_PULSE: begin
          qm_soft_state <= SOFT_WAIT;
          qm_soft_count <= SOFT_WAIT_CYCLES;
        end
        default: begin
          if (qm_soft_count == 3'd0) begin
            qm_soft_state <= SOFT_IDLE;
          end else begin
            qm_soft_count <= qm_soft_count - 3'd1;
          end
        end
      endcase
    end
  end

  assign qm_unit_reset = qm_unit_reset_pulse;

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
      qm_half_iter_cost_q   <= 8'd96;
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

  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      qm_queue_idle_seen <= 8'hFF;
    end else begin
      qm_queue_idle_seen <= qm_queue_idle;
    end
  end

  genvar q;
  generate
    for (q = 0; q < 8; q = q + 1) begin : g_queue
      localparam [2:0] QUEUE = q;

      reg [34:0] qm_win_base;
      reg [34:0] qm_win_limit;
      reg [34:0] qm_harq_base_q;
      reg [34:0] qm_harq_limit_q;
      reg [7:0] qm_weight_q;
      reg [3:0] qm_cap_q;
      reg qm_latency_q;
      reg [3:0] qm_iter_cap;
      reg [1:0] qm_correction;
      reg [4:0] qm_scale;
      reg [23:0] qm_crc_poly;
      reg [4:0] qm_crc_length;
      reg [23:0] qm_crc_init;
      reg [159:0] qm_colperm;

      reg [33:0] qm_dbase;
      reg [3:0] qm_dsize;
      reg [11:0] qm_dtail;
      reg [34:0] qm_cbase;
      reg [3:0] qm_csize;
      reg [11:0] qm_chead;
      reg [2:0] qm_irq_enable;
      reg [2:0] qm_irq_status;
      reg qm_enable;
      reg qm_drain_busy;
      reg qm_drain_done;
      reg qm_reset_busy_q;
      reg qm_reset_done;
      reg qm_error;
      reg [1:0] qm_error_cause;
      reg qm_pointer_stale;
      reg qm_reset_finish_q;
      reg qm_irq_q;

      wire qm_priv_hit = reg_write && qm_wr_priv_queue && (qm_wr_priv_index == QUEUE);
      wire qm_tenant_hit = reg_write && qm_wr_tenant && (qm_wr_tenant_index == QUEUE);
      wire [7:0] qm_priv_reg = qm_wr_offset[7:0];
      wire [11:0] qm_tenant_reg = qm_wr_offset;
      wire qm_idle = qm_queue_idle[q];

      // write checks
      wire qm_window_reg = (qm_priv_reg <= TF_PQ_HARQ_LIMIT_HI);
      wire qm_ring_reg = (qm_tenant_reg == TF_TQ_DESC_BASE_LO) ||
          (qm_tenant_reg == TF_TQ_DESC_BASE_HI) || (qm_tenant_reg == TF_TQ_DESC_SIZE) ||
          (qm_tenant_reg == TF_TQ_CPL_BASE_LO) || (qm_tenant_reg == TF_TQ_CPL_BASE_HI) ||
          (qm_tenant_reg == TF_TQ_CPL_SIZE);
      wire qm_priv_refused = qm_priv_hit && qm_window_reg && (qm_enable || !qm_idle);
      wire qm_tenant_refused = qm_tenant_hit && qm_ring_reg && qm_enable;
      wire qm_write_ok = !qm_soft_busy && !qm_priv_refused && !qm_tenant_refused;
      wire qm_priv_write = qm_priv_hit && qm_write_ok;
      wire qm_tenant_write = qm_tenant_hit && qm_write_ok;

      assign qm_wr_error_queue[q] = qm_priv_refused || qm_tenant_refused;

      // privileged block
      wire [26:0] qm_next_win_base = merge_addr(qm_win_base[26:0], reg_write_data, reg_write_strb);
      wire [7:0] qm_next_win_base_hi = merge_byte(
          qm_win_base[34:27], reg_write_data, reg_write_strb
      );
      wire [26:0] qm_next_win_limit = merge_addr(
          qm_win_limit[26:0], reg_write_data, reg_write_strb
      );
      wire [7:0] qm_next_win_limit_hi = merge_byte(
          qm_win_limit[34:27], reg_write_data, reg_write_strb
      );
      wire [26:0] qm_next_harq_base = merge_addr(
          qm_harq_base_q[26:0], reg_write_data, reg_write_strb
      );
      wire [7:0] qm_next_harq_base_hi = merge_byte(
          qm_harq_base_q[34:27], reg_write_data, reg_write_strb
      );
      wire [26:0] qm_next_harq_limit = merge_addr(
          qm_harq_limit_q[26:0], reg_write_data, reg_write_strb
      );
      wire [7:0] qm_next_harq_limit_hi = merge_byte(
          qm_harq_limit_q[34:27], reg_write_data, reg_write_strb
      );
      wire [23:0] qm_next_crc_poly = merge_low(qm_crc_poly, reg_write_data, reg_write_strb);
      wire [23:0] qm_next_crc_init = merge_low(qm_crc_init, reg_write_data, reg_write_strb);
      wire [25:0] qm_next_dbase = merge_ring_addr(qm_dbase[25:0], reg_write_data, reg_write_strb);
      wire [7:0] qm_next_dbase_hi = merge_byte(qm_dbase[33:26], reg_write_data, reg_write_strb);
      wire [11:0] qm_next_dtail = merge_index(qm_dtail, reg_write_data, reg_write_strb);
      wire [26:0] qm_next_cbase = merge_addr(qm_cbase[26:0], reg_write_data, reg_write_strb);
      wire [7:0] qm_next_cbase_hi = merge_byte(qm_cbase[34:27], reg_write_data, reg_write_strb);
      wire [11:0] qm_next_chead = merge_index(qm_chead, reg_write_data, reg_write_strb);

      always @(posedge clk or negedge unit_rst_n) begin : p_priv
        integer entry;
        if (!unit_rst_n) begin
          qm_win_base     <= 35'd0;
          qm_win_limit    <= 35'd0;
          qm_harq_base_q  <= 35'd0;
          qm_harq_limit_q <= 35'd0;
          qm_weight_q     <= 8'd1;
          qm_cap_q        <= 4'd8;
          qm_latency_q    <= 1'b0;
          qm_iter_cap     <= 4'd6;
          qm_correction   <= TF_CORR_BESTFIT;
          qm_scale        <= TF_SCALE_ONE;
          qm_crc_poly     <= 24'd0;
          qm_crc_length   <= 5'd0;
          qm_crc_init     <= 24'd0;
          for (entry = 0; entry < 32; entry = entry + 1) begin
            qm_colperm[5*entry+:5] <= entry[4:0];
          end
        end else if (qm_priv_write) begin
          case (qm_priv_reg)
            TF_PQ_WIN_BASE_LO: qm_win_base[26:0] <= qm_next_win_base;
            TF_PQ_WIN_BASE_HI: qm_win_base[34:27] <= qm_next_win_base_hi;
            TF_PQ_WIN_LIMIT_LO: qm_win_limit[26:0] <= qm_next_win_limit;
            TF_PQ_WIN_LIMIT_HI: qm_win_limit[34:27] <= qm_next_win_limit_hi;
            TF_PQ_HARQ_BASE_LO: qm_harq_base_q[26:0] <= qm_next_harq_base;
            TF_PQ_HARQ_BASE_HI: qm_harq_base_q[34:27] <= qm_next_harq_base_hi;
            TF_PQ_HARQ_LIMIT_LO: qm_harq_limit_q[26:0] <= qm_next_harq_limit;
            TF_PQ_HARQ_LIMIT_HI: qm_harq_limit_q[34:27] <= qm_next_harq_limit_hi;
            TF_PQ_SCHED: begin
              if (reg_write_strb[0]) qm_weight_q <= reg_write_data[7:0];
              if (reg_write_strb[1]) qm_cap_q <= reg_write_data[11:8];
              if (reg_write_strb[2]) qm_latency_q <= reg_write_data[16];
            end
            TF_PQ_DECODE: begin
              if (reg_write_strb[0]) begin
                qm_iter_cap   <= reg_write_data[3:0];
                qm_correction <= reg_write_data[5:4];
              end
              if (reg_write_strb[1]) qm_scale <= reg_write_data[12:8];
            end
            TF_PQ_CRC_POLY: qm_crc_poly <= qm_next_crc_poly;
            TF_PQ_CRC_LENGTH: begin
              if (reg_write_strb[0]) qm_crc_length <= reg_write_data[4:0];
            end
            TF_PQ_CRC_INIT: qm_crc_init <= qm_next_crc_init;
            default: begin
              if (qm_priv_reg[7:5] == TF_PQ_COLPERM[7:5]) begin
                for (entry = 0; entry < 32; entry = entry + 1) begin
                  if (qm_priv_reg[4:2] == entry[4:2] && reg_write_strb[entry[1:0]]) begin
                    qm_colperm[5*entry+:5] <= reg_write_data[8*entry[1:0]+:5];
                  end
                end
              end
            end
          endcase
        end
      end

      // tenant page and queue control
      wire [11:0] qm_dmask = ring_mask(qm_dsize);
      wire [11:0] qm_cmask = ring_mask(qm_csize);
      wire qm_ctrl_hit = qm_tenant_write && (qm_tenant_reg == TF_TQ_CTRL) && reg_write_strb[0];
      wire qm_reset_start = qm_ctrl_hit && reg_write_data[TF_QCTRL_RESET_BIT] && !qm_reset_busy_q;
      wire        qm_drain_start = qm_ctrl_hit && !qm_reset_start && !qm_reset_busy_q &&
          reg_write_data[TF_QCTRL_DRAIN_BIT];
      wire qm_enable_write = qm_ctrl_hit && !qm_reset_start && !qm_drain_start && !qm_reset_busy_q;
      wire qm_enable_rise = qm_enable_write && reg_write_data[TF_QCTRL_ENABLE_BIT] && !qm_enable;
      wire qm_reset_finish = qm_reset_busy_q && qm_queue_settled[q];
      wire qm_drain_finish = qm_drain_busy && qm_queue_settled[q];
      wire qm_fetch_error_hit = fetch_error_valid && (fetch_error_queue == QUEUE);
      wire qm_cpl_error_hit = cpl_error_valid && (cpl_error_queue == QUEUE);
      wire qm_cpl_done_hit = cpl_done_valid && (cpl_done_queue == QUEUE);
      wire [2:0] qm_irq_set;
      wire [2:0] qm_irq_clear;

      assign qm_irq_set[TF_IRQ_COMPLETION_BIT] = qm_cpl_done_hit;
      assign qm_irq_set[TF_IRQ_ERROR_BIT] = qm_fetch_error_hit || qm_cpl_error_hit;
      assign qm_irq_set[TF_IRQ_DONE_BIT] = qm_reset_finish || qm_drain_finish;
      assign qm_irq_clear = (qm_tenant_write && qm_tenant_reg == TF_TQ_IRQ_STATUS) ?
          qm_wr_set[2:0] : 3'd0;

      always @(posedge clk or negedge unit_rst_n) begin
        if (!unit_rst_n) begin
          qm_dbase          <= 34'd0;
          qm_dsize          <= 4'd0;
          qm_dtail          <= 12'd0;
          qm_cbase          <= 35'd0;
          qm_csize          <= 4'd0;
          qm_chead          <= 12'd0;
          qm_irq_enable     <= 3'd0;
          qm_irq_status     <= 3'd0;
          qm_enable         <= 1'b0;
          qm_drain_busy     <= 1'b0;
          qm_drain_done     <= 1'b0;
          qm_reset_busy_q   <= 1'b0;
          qm_reset_done     <= 1'b0;
          qm_error          <= 1'b0;
          qm_error_cause    <= TF_QERR_NONE;
          qm_pointer_stale  <= 1'b0;
          qm_reset_finish_q <= 1'b0;
          qm_irq_q          <= 1'b0;
        end else begin
          qm_reset_finish_q <= qm_reset_finish;
          qm_irq_q          <= |(qm_irq_status & qm_irq_enable);

          if (qm_tenant_write) begin
            case (qm_tenant_reg)
              TF_TQ_DESC_BASE_LO: qm_dbase[25:0] <= qm_next_dbase;
              TF_TQ_DESC_BASE_HI: qm_dbase[33:26] <= qm_next_dbase_hi;
              TF_TQ_DESC_SIZE: begin
                if (reg_write_strb[0]) qm_dsize <= reg_write_data[3:0];
              end
              TF_TQ_DESC_TAIL: qm_dtail <= qm_next_dtail & qm_dmask;
              TF_TQ_CPL_BASE_LO: qm_cbase[26:0] <= qm_next_cbase;
              TF_TQ_CPL_BASE_HI: qm_cbase[34:27] <= qm_next_cbase_hi;
              TF_TQ_CPL_SIZE: begin
                if (reg_write_strb[0]) qm_csize <= reg_write_data[3:0];
              end
              TF_TQ_CPL_HEAD: qm_chead <= qm_next_chead & qm_cmask;
              TF_TQ_IRQ_ENABLE: begin
                if (reg_write_strb[0]) qm_irq_enable <= reg_write_data[2:0];
              end
              default: ;
            endcase
          end

          qm_irq_status <= (qm_irq_status & ~qm_irq_clear) | qm_irq_set;

          // queue control
          if (qm_reset_start || (qm_soft_abort && !qm_reset_busy_q)) begin
            qm_reset_busy_q <= 1'b1;
            qm_enable       <= 1'b0;
            qm_drain_busy   <= 1'b0;
            qm_drain_done   <= 1'b0;
            qm_reset_done   <= 1'b0;
          end else if (qm_reset_finish) begin
            qm_reset_busy_q  <= 1'b0;
            qm_reset_done    <= 1'b1;
            qm_drain_done    <= 1'b0;
            qm_pointer_stale <= 1'b1;
          end else if (qm_drain_start) begin
            qm_drain_busy <= 1'b1;
            qm_drain_done <= 1'b0;
            qm_enable     <= 1'b0;
          end else if (qm_drain_finish) begin
            qm_drain_busy <= 1'b0;
            qm_drain_done <= 1'b1;
          end else if (qm_enable_write) begin
            qm_enable <= reg_write_data[TF_QCTRL_ENABLE_BIT];
            if (qm_enable_rise) begin
              qm_drain_busy    <= 1'b0;
              qm_drain_done    <= 1'b0;
              qm_reset_done    <= 1'b0;
              qm_pointer_stale <= 1'b0;
              if (qm_pointer_stale) begin
                qm_dtail <= 12'd0;
                qm_chead <= 12'd0;
              end
            end
          end

          // error state, the first cause is kept
          if (qm_reset_finish) begin
            qm_error       <= 1'b0;
            qm_error_cause <= TF_QERR_NONE;
          end else if (!qm_error && qm_fetch_error_hit) begin
            qm_error       <= 1'b1;
            qm_error_cause <= fetch_error_cause;
          end else if (!qm_error && qm_cpl_error_hit) begin
            qm_error       <= 1'b1;
            qm_error_cause <= cpl_error_cause;
          end
        end
      end

      assign qm_fetch_enable[q] = qm_enable && !qm_error && !qm_reset_busy_q && !qm_soft_busy;
      assign qm_pointer_clear[q] = qm_enable_rise && qm_pointer_stale;
      assign qm_abort_mask[q] = qm_reset_busy_q;
      assign qm_queue_reset_done[q] = qm_reset_finish_q;
      assign irq[q] = qm_irq_q;

      assign qm_desc_base[34*q+:34] = qm_dbase;
      assign qm_desc_size[4*q+:4] = qm_dsize;
      assign qm_desc_tail[12*q+:12] = qm_dtail;
      assign qm_cpl_base[35*q+:35] = qm_cbase;
      assign qm_cpl_size[4*q+:4] = qm_csize;
      assign qm_cpl_head[12*q+:12] = qm_chead;
      assign qm_window_base[40*q+:40] = {qm_win_base, 5'd0};
      assign qm_window_limit[40*q+:40] = {qm_win_limit, 5'd0};
      assign qm_harq_base[40*q+:40] = {qm_harq_base_q, 5'd0};
      assign qm_harq_limit[40*q+:40] = {qm_harq_limit_q, 5'd0};
      assign qm_weight[8*q+:8] = qm_weight_q;
      assign qm_inflight_cap[4*q+:4] = (qm_cap_q == 4'd0) ? 4'd1 : qm_cap_q;
      assign qm_latency_class[q] = qm_latency_q;

      // settings snapshot, caps and lengths already in their acting values
      assign qm_settings[225*q+:225] = {
        qm_colperm,
        qm_crc_init,
        (qm_crc_length > 5'd24) ? 5'd24 : qm_crc_length,
        qm_crc_poly,
        qm_latency_q,
        (qm_iter_cap == 4'd0) ? 4'd1 : qm_iter_cap,
        qm_scale,
        qm_correction
      };

      // read values
      reg [31:0] qm_priv_value;
      reg [31:0] qm_tenant_value;

      always @(*) begin : p_priv_read
        integer entry;
        entry = 0;
        qm_priv_value = 32'd0;
        case (qm_rd_offset[7:0])
          TF_PQ_WIN_BASE_LO: qm_priv_value = {qm_win_base[26:0], 5'd0};
          TF_PQ_WIN_BASE_HI: qm_priv_value = {24'd0, qm_win_base[34:27]};
          TF_PQ_WIN_LIMIT_LO: qm_priv_value = {qm_win_limit[26:0], 5'd0};
          TF_PQ_WIN_LIMIT_HI: qm_priv_value = {24'd0, qm_win_limit[34:27]};
          TF_PQ_HARQ_BASE_LO: qm_priv_value = {qm_harq_base_q[26:0], 5'd0};
          TF_PQ_HARQ_BASE_HI: qm_priv_value = {24'd0, qm_harq_base_q[34:27]};
          TF_PQ_HARQ_LIMIT_LO: qm_priv_value = {qm_harq_limit_q[26:0], 5'd0};
          TF_PQ_HARQ_LIMIT_HI: qm_priv_value = {24'd0, qm_harq_limit_q[34:27]};
          TF_PQ_SCHED: qm_priv_value = {15'd0, qm_latency_q, 4'd0, qm_cap_q, qm_weight_q};
          TF_PQ_DECODE: qm_priv_value = {19'd0, qm_scale, 2'd0, qm_correction, qm_iter_cap};
          TF_PQ_CRC_POLY: qm_priv_value = {8'd0, qm_crc_poly};
          TF_PQ_CRC_LENGTH: qm_priv_value = {27'd0, qm_crc_length};
          TF_PQ_CRC_INIT: qm_priv_value = {8'd0, qm_crc_init};
          default: begin
            if (qm_rd_offset[7:5] == TF_PQ_COLPERM[7:5]) begin
              for (entry = 0; entry < 32; entry = entry + 1) begin
                if (qm_rd_offset[4:2] == entry[4:2]) begin
                  qm_priv_value[8*entry[1:0]+:5] = qm_colperm[5*entry+:5];
                end
              end
            end
          end
        endcase
      end

      always @(*) begin
        qm_tenant_value = 32'd0;
        case (qm_rd_offset)
          TF_TQ_DESC_BASE_LO: qm_tenant_value = {qm_dbase[25:0], 6'd0};
          TF_TQ_DESC_BASE_HI: qm_tenant_value = {24'd0, qm_dbase[33:26]};
          TF_TQ_DESC_SIZE: qm_tenant_value = {28'd0, qm_dsize};
          TF_TQ_DESC_TAIL: qm_tenant_value = {20'd0, qm_dtail};
          TF_TQ_DESC_HEAD: qm_tenant_value = {20'd0, fetch_desc_head[12*q+:12]};
          TF_TQ_CPL_BASE_LO: qm_tenant_value = {qm_cbase[26:0], 5'd0};
          TF_TQ_CPL_BASE_HI: qm_tenant_value = {24'd0, qm_cbase[34:27]};
          TF_TQ_CPL_SIZE: qm_tenant_value = {28'd0, qm_csize};
          TF_TQ_CPL_TAIL: qm_tenant_value = {20'd0, cpl_tail[12*q+:12]};
          TF_TQ_CPL_HEAD: qm_tenant_value = {20'd0, qm_chead};
          TF_TQ_IRQ_ENABLE: qm_tenant_value = {29'd0, qm_irq_enable};
          TF_TQ_IRQ_STATUS: qm_tenant_value = {29'd0, qm_irq_status};
          TF_TQ_CTRL: qm_tenant_value = {29'd0, qm_reset_busy_q, qm_drain_busy, qm_enable};
          TF_TQ_STATUS:
          qm_tenant_value = {
            12'd0,
            queue_jobs[4*q+:4],
            6'd0,
            qm_error_cause,
            2'd0,
            qm_reset_done,
            qm_idle,
            qm_error,
            qm_reset_busy_q,
            qm_drain_done,
            qm_enable
          };
          default: ;
        endcase
      end

      assign qm_priv_read[q]   = qm_priv_value;
      assign qm_tenant_read[q] = qm_tenant_value;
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

  // HI halves latched by LO reads, cleared with the queue's counters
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
