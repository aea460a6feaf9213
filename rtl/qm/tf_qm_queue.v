// Registers and control of one host queue
module tf_qm_queue (
    input clk,
    input unit_rst_n,

    // register writes
    input         priv_hit,
    input         tenant_hit,
    input  [11:0] write_offset,
    input  [31:0] reg_write_data,
    input  [ 3:0] reg_write_strb,
    output        qm_write_error,

    // soft reset and queue state
    input       soft_busy,
    input       soft_abort,
    input       queue_idle,
    input       queue_settled,
    input       fetch_error_hit,
    input [1:0] fetch_error_cause,
    input       cpl_error_hit,
    input [1:0] cpl_error_cause,
    input       cpl_done_hit,

    // register reads
    input  [11:0] read_offset,
    input  [11:0] desc_head,
    input  [11:0] cpl_tail,
    input  [ 3:0] jobs,
    output [31:0] qm_priv_read,
    output [31:0] qm_tenant_read,

    output qm_fetch_enable,
    output qm_pointer_clear,
    output qm_abort_mask,
    output qm_queue_reset_done,
    output irq,

    output [ 33:0] qm_desc_base,
    output [  3:0] qm_desc_size,
    output [ 11:0] qm_desc_tail,
    output [ 34:0] qm_cpl_base,
    output [  3:0] qm_cpl_size,
    output [ 11:0] qm_cpl_head,
    output [ 39:0] qm_window_base,
    output [ 39:0] qm_window_limit,
    output [ 39:0] qm_harq_base,
    output [ 39:0] qm_harq_limit,
    output [224:0] qm_settings,
    output [  7:0] qm_weight,
    output [  3:0] qm_inflight_cap,
    output         qm_latency_class
);

  `include "tf_defs.vh"
  `include "tf_reg_merge.vh"

  // ring index mask, sizes above 12 act as 12
  function [11:0] ring_mask;
    input [3:0] size;
    begin
      ring_mask = (size >= 4'd12) ? 12'hFFF : ((12'd1 << size) - 12'd1);
    end
  endfunction

  // bits of a W1C or W1S write
  wire [2:0] qm_write_set = reg_write_strb[0] ? reg_write_data[2:0] : 3'd0;

  // register state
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

  wire [7:0] qm_priv_reg = write_offset[7:0];
  wire [11:0] qm_tenant_reg = write_offset;
  wire qm_idle = queue_idle;

  // write checks
  wire qm_window_reg = (qm_priv_reg <= TF_PQ_HARQ_LIMIT_HI);
  wire qm_ring_reg = (qm_tenant_reg == TF_TQ_DESC_BASE_LO) ||
      (qm_tenant_reg == TF_TQ_DESC_BASE_HI) || (qm_tenant_reg == TF_TQ_DESC_SIZE) ||
      (qm_tenant_reg == TF_TQ_CPL_BASE_LO) || (qm_tenant_reg == TF_TQ_CPL_BASE_HI) ||
      (qm_tenant_reg == TF_TQ_CPL_SIZE);
  wire qm_queue_locked = qm_enable || !qm_idle;
  wire qm_priv_refused = priv_hit && qm_window_reg && qm_queue_locked;
  wire qm_tenant_refused = tenant_hit && qm_ring_reg && qm_queue_locked;
  wire qm_write_ok = !soft_busy && !qm_priv_refused && !qm_tenant_refused;
  wire qm_priv_write = priv_hit && qm_write_ok;
  wire qm_tenant_write = tenant_hit && qm_write_ok;

  assign qm_write_error = qm_priv_refused || qm_tenant_refused;

  // privileged block
  wire [26:0] qm_next_win_base = merge_addr(qm_win_base[26:0], reg_write_data, reg_write_strb);
  wire [7:0] qm_next_win_base_hi = merge_byte(qm_win_base[34:27], reg_write_data, reg_write_strb);
  wire [26:0] qm_next_win_limit = merge_addr(qm_win_limit[26:0], reg_write_data, reg_write_strb);
  wire [7:0] qm_next_win_limit_hi = merge_byte(qm_win_limit[34:27], reg_write_data, reg_write_strb);
  wire [26:0] qm_next_harq_base = merge_addr(qm_harq_base_q[26:0], reg_write_data, reg_write_strb);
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
  wire qm_reset_finish = qm_reset_busy_q && queue_settled;
  wire qm_drain_finish = qm_drain_busy && queue_settled;
  wire [2:0] qm_irq_set;
  wire [2:0] qm_irq_clear;

  assign qm_irq_set[TF_IRQ_COMPLETION_BIT] = cpl_done_hit;
  assign qm_irq_set[TF_IRQ_ERROR_BIT] = fetch_error_hit || cpl_error_hit;
  assign qm_irq_set[TF_IRQ_DONE_BIT] = qm_reset_finish || qm_drain_finish;
  assign qm_irq_clear = (qm_tenant_write && qm_tenant_reg == TF_TQ_IRQ_STATUS) ?
      qm_write_set : 3'd0;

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
      if (qm_reset_start || (soft_abort && !qm_reset_busy_q)) begin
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
      end else if (qm_drain_finish && !qm_enable_rise) begin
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
      end else if (!qm_error && fetch_error_hit) begin
        qm_error       <= 1'b1;
        qm_error_cause <= fetch_error_cause;
      end else if (!qm_error && cpl_error_hit) begin
        qm_error       <= 1'b1;
        qm_error_cause <= cpl_error_cause;
      end
    end
  end

  assign qm_fetch_enable = qm_enable && !qm_error && !qm_reset_busy_q && !soft_busy;
  assign qm_pointer_clear = qm_enable_rise && qm_pointer_stale;
  assign qm_abort_mask = qm_reset_busy_q;
  assign qm_queue_reset_done = qm_reset_finish_q;
  assign irq = qm_irq_q;

  assign qm_desc_base = qm_dbase;
  assign qm_desc_size = qm_dsize;
  assign qm_desc_tail = qm_dtail;
  assign qm_cpl_base = qm_cbase;
  assign qm_cpl_size = qm_csize;
  assign qm_cpl_head = qm_chead;
  assign qm_window_base = {qm_win_base, 5'd0};
  assign qm_window_limit = {qm_win_limit, 5'd0};
  assign qm_harq_base = {qm_harq_base_q, 5'd0};
  assign qm_harq_limit = {qm_harq_limit_q, 5'd0};
  assign qm_weight = qm_weight_q;
  assign qm_inflight_cap = (qm_cap_q == 4'd0) ? 4'd1 : qm_cap_q;
  assign qm_latency_class = qm_latency_q;

  // settings snapshot, acting values
  assign qm_settings = {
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
    case (read_offset[7:0])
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
        if (read_offset[7:5] == TF_PQ_COLPERM[7:5]) begin
          for (entry = 0; entry < 32; entry = entry + 1) begin
            if (read_offset[4:2] == entry[4:2]) begin
              qm_priv_value[8*entry[1:0]+:5] = qm_colperm[5*entry+:5];
            end
          end
        end
      end
    endcase
  end

  always @(*) begin
    qm_tenant_value = 32'd0;
    case (read_offset)
      TF_TQ_DESC_BASE_LO: qm_tenant_value = {qm_dbase[25:0], 6'd0};
      TF_TQ_DESC_BASE_HI: qm_tenant_value = {24'd0, qm_dbase[33:26]};
      TF_TQ_DESC_SIZE: qm_tenant_value = {28'd0, qm_dsize};
      TF_TQ_DESC_TAIL: qm_tenant_value = {20'd0, qm_dtail};
      TF_TQ_DESC_HEAD: qm_tenant_value = {20'd0, desc_head};
      TF_TQ_CPL_BASE_LO: qm_tenant_value = {qm_cbase[26:0], 5'd0};
      TF_TQ_CPL_BASE_HI: qm_tenant_value = {24'd0, qm_cbase[34:27]};
      TF_TQ_CPL_SIZE: qm_tenant_value = {28'd0, qm_csize};
      TF_TQ_CPL_TAIL: qm_tenant_value = {20'd0, cpl_tail};
      TF_TQ_CPL_HEAD: qm_tenant_value = {20'd0, qm_chead};
      TF_TQ_IRQ_ENABLE: qm_tenant_value = {29'd0, qm_irq_enable};
      TF_TQ_IRQ_STATUS: qm_tenant_value = {29'd0, qm_irq_status};
      TF_TQ_CTRL: qm_tenant_value = {29'd0, qm_reset_busy_q, qm_drain_busy, qm_enable};
      TF_TQ_STATUS:
      qm_tenant_value = {
        12'd0,
        jobs,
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

  assign qm_priv_read   = qm_priv_value;
  assign qm_tenant_read = qm_tenant_value;

endmodule
