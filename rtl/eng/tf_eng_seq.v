// Job sequencer of the engine. It takes the next clean job in dispatch order,
// latches its settings and computes the tail vector of each decoder, then
// hands the job to tf_itc until its slot is done.
module tf_eng_seq (
    input clk,
    input rst_n,

    // slots
    input              seq_ready,
    input      [  1:0] slot_wait,
    input      [  1:0] slot_run,
    input      [  1:0] slot_done,
    input      [  1:0] slot_table_mode,
    input      [  1:0] slot_table_set,
    // only some job fields used
    /* verilator lint_off UNUSEDSIGNAL */
    input      [743:0] seq_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input      [ 95:0] slot_tail_0,
    input      [ 95:0] slot_tail_1,
    input              eng_copy_next,
    input              itc_idle,
    output reg [  2:0] seq_state,
    output reg         seq_slot,

    // settings of the running job
    output reg         eng_code,
    output reg         eng_mode,
    output reg [ 13:0] eng_k,
    output reg [ 10:0] eng_length,
    output reg [ 13:0] eng_f1,
    output reg [ 13:0] eng_f2,
    output reg [  1:0] eng_correction,
    output reg [  4:0] eng_scale,
    output reg [  4:0] eng_half_cap,
    output reg [  1:0] eng_et_mode,
    output reg [ 23:0] eng_crc_poly,
    output reg [  4:0] eng_crc_length,
    output reg [ 23:0] eng_crc_init,
    output reg [  2:0] eng_queue,
    output reg         eng_table_set,
    output reg         eng_copy_base,
    output reg [207:0] eng_tail_beta_1,
    output reg [207:0] eng_tail_beta_2,
    output reg         eng_job_start
);

  `include "tf_defs.vh"

  localparam VW = TF_METRIC_VECTOR_WIDTH;

  localparam [2:0] SEQ_IDLE = 3'd0;
  localparam [2:0] SEQ_TAIL_1 = 3'd1;
  localparam [2:0] SEQ_TAIL_1_WAIT = 3'd2;
  localparam [2:0] SEQ_TAIL_2 = 3'd3;
  localparam [2:0] SEQ_TAIL_2_WAIT = 3'd4;
  localparam [2:0] SEQ_RUN = 3'd5;

  localparam DESC0 = TF_JOB_DESC_LSB;
  localparam DESC1 = TF_JOB_DESC_LSB + 32 * TF_DW_K;
  localparam DESC4 = TF_JOB_DESC_LSB + 32 * TF_DW_QPP;
  localparam QUEUE_LSB = TF_JOB_HANDLE_LSB + TF_JOB_ENTRY_WIDTH;

  reg [95:0] eng_tail_entries;

  // only some job fields used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] seq_desc0 = seq_job[DESC0+:32];
  wire [TF_SET_WIDTH-1:0] seq_set = seq_job[TF_JOB_SET_LSB+:TF_SET_WIDTH];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  3:0] seq_queue_cap = (seq_set[TF_SET_ITER_LSB+:4] == 4'd0) ? 4'd1 : seq_set[TF_SET_ITER_LSB+:4];
  wire [3:0] seq_desc_cap = seq_desc0[TF_D0_ITER_LSB+:TF_D0_ITER_WIDTH];
  wire [  3:0] seq_cap = (seq_desc_cap != 4'd0 && seq_desc_cap < seq_queue_cap) ? seq_desc_cap : seq_queue_cap;
  wire [  4:0] seq_crc_length = (seq_set[TF_SET_CRC_LEN_LSB+:5] > 5'd24) ? 5'd24 : seq_set[TF_SET_CRC_LEN_LSB+:5];

  wire tail_valid;
  wire [VW-1:0] tail_beta;
  reg tail_start;
  reg [31:0] tail_ls;
  reg [31:0] tail_lp;

  wire [95:0] seq_tail = seq_slot ? slot_tail_1 : slot_tail_0;

  // tail steps of each decoder, in stream table order
  wire [7:0] tail_d0_0 = eng_tail_entries[0+:8];
  wire [7:0] tail_d1_0 = eng_tail_entries[8+:8];
  wire [7:0] tail_d2_0 = eng_tail_entries[16+:8];
  wire [7:0] tail_d0_1 = eng_tail_entries[24+:8];
  wire [7:0] tail_d1_1 = eng_tail_entries[32+:8];
  wire [7:0] tail_d2_1 = eng_tail_entries[40+:8];
  wire [7:0] tail_d0_2 = eng_tail_entries[48+:8];
  wire [7:0] tail_d1_2 = eng_tail_entries[56+:8];
  wire [7:0] tail_d2_2 = eng_tail_entries[64+:8];
  wire [7:0] tail_d0_3 = eng_tail_entries[72+:8];
  wire [7:0] tail_d1_3 = eng_tail_entries[80+:8];
  wire [7:0] tail_d2_3 = eng_tail_entries[88+:8];

  wire [31:0] tail_ls_lte_1 = {8'd0, tail_d1_1, tail_d2_0, tail_d0_0};
  wire [31:0] tail_lp_lte_1 = {8'd0, tail_d2_1, tail_d0_1, tail_d1_0};
  wire [31:0] tail_ls_lte_2 = {8'd0, tail_d1_3, tail_d2_2, tail_d0_2};
  wire [31:0] tail_lp_lte_2 = {8'd0, tail_d2_3, tail_d0_3, tail_d1_2};
  wire [31:0] tail_ls_ccsds_1 = {tail_d0_3, tail_d0_2, tail_d0_1, tail_d0_0};
  wire [31:0] tail_lp_ccsds_1 = {tail_d1_3, tail_d1_2, tail_d1_1, tail_d1_0};
  wire [31:0] tail_lp_ccsds_2 = {tail_d2_3, tail_d2_2, tail_d2_1, tail_d2_0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state <= SEQ_IDLE;
      seq_slot <= 1'b0;
      eng_code <= TF_CODE_LTE;
      eng_mode <= TF_ILV_QPP;
      eng_k <= 14'd0;
      eng_length <= 11'd0;
      eng_f1 <= 14'd0;
      eng_f2 <= 14'd0;
      eng_correction <= TF_CORR_MAXLOG;
      eng_scale <= TF_SCALE_ONE;
      eng_half_cap <= 5'd2;
      eng_et_mode <= TF_ET_OFF;
      eng_crc_poly <= 24'd0;
      eng_crc_length <= 5'd0;
      eng_crc_init <= 24'd0;
      eng_queue <= {TF_QUEUE_WIDTH{1'b0}};
      eng_table_set <= 1'b0;
      eng_copy_base <= 1'b0;
      eng_tail_entries <= 96'd0;
      eng_job_start <= 1'b0;
      tail_start <= 1'b0;
      tail_ls <= 32'd0;
      tail_lp <= 32'd0;
    end else begin
      eng_job_start <= 1'b0;
      tail_start <= 1'b0;
      case (seq_state)
        SEQ_IDLE: begin
          if (seq_ready) begin
            eng_code <= seq_desc0[TF_D0_CODE_BIT];
            eng_mode <= seq_desc0[TF_D0_ILV_BIT];
            eng_k <= seq_job[DESC1+:TF_K_WIDTH];
            eng_length <= seq_job[DESC1+3+:11];
            eng_f1 <= seq_job[DESC4+:TF_K_WIDTH];
            eng_f2 <= seq_job[DESC4+TF_QPP_F2_LSB+:TF_K_WIDTH];
            eng_correction <= seq_set[TF_SET_CORR_LSB+:TF_CORR_WIDTH];
            eng_scale <= seq_set[TF_SET_SCALE_LSB+:TF_SCALE_WIDTH];
            eng_half_cap <= {seq_cap, 1'b0};
            eng_et_mode <= seq_desc0[TF_D0_ET_LSB+:TF_D0_ET_WIDTH];
            eng_crc_poly <= seq_set[TF_SET_CRC_POLY_LSB+:TF_CRC_WIDTH];
            eng_crc_length <= seq_crc_length;
            eng_crc_init <= seq_set[TF_SET_CRC_INIT_LSB+:TF_CRC_WIDTH];
            eng_queue <= seq_job[QUEUE_LSB+:TF_QUEUE_WIDTH];
            eng_table_set <= slot_table_mode[seq_slot] ? slot_table_set[seq_slot] : eng_table_set;
            eng_copy_base <= eng_copy_next;
            eng_tail_entries <= seq_tail;
            seq_state <= SEQ_TAIL_1;
          end else if (!slot_wait[seq_slot] && slot_wait[~seq_slot] && !slot_run[seq_slot]) begin
            seq_slot <= ~seq_slot;
          end
        end

        SEQ_TAIL_1: begin
          tail_start <= 1'b1;
          tail_ls <= (eng_code == TF_CODE_CCSDS) ? tail_ls_ccsds_1 : tail_ls_lte_1;
          tail_lp <= (eng_code == TF_CODE_CCSDS) ? tail_lp_ccsds_1 : tail_lp_lte_1;
          seq_state <= SEQ_TAIL_1_WAIT;
        end

        SEQ_TAIL_1_WAIT: begin
          if (tail_valid && !tail_start) begin
            seq_state <= SEQ_TAIL_2;
          end
        end

        SEQ_TAIL_2: begin
          tail_start <= 1'b1;
          tail_ls <= (eng_code == TF_CODE_CCSDS) ? 32'd0 : tail_ls_lte_2;
          tail_lp <= (eng_code == TF_CODE_CCSDS) ? tail_lp_ccsds_2 : tail_lp_lte_2;
          seq_state <= SEQ_TAIL_2_WAIT;
        end

        SEQ_TAIL_2_WAIT: begin
          if (tail_valid && !tail_start) begin
            eng_job_start <= 1'b1;
            seq_state <= SEQ_RUN;
          end
        end

        SEQ_RUN: begin
          if (!eng_job_start && itc_idle && slot_done[seq_slot]) begin
            seq_state <= SEQ_IDLE;
            seq_slot  <= ~seq_slot;
          end
        end

        default: begin
          seq_state <= SEQ_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (seq_state == SEQ_TAIL_1_WAIT && tail_valid && !tail_start) begin
      eng_tail_beta_1 <= tail_beta;
    end
    if (seq_state == SEQ_TAIL_2_WAIT && tail_valid && !tail_start) begin
      eng_tail_beta_2 <= tail_beta;
    end
  end

  tf_map_tail u_tail (
      .clk       (clk),
      .rst_n     (rst_n),
      .tail_start(tail_start),
      .tail_code (eng_code),
      .tail_ls   (tail_ls),
      .tail_lp   (tail_lp),
      .tail_beta (tail_beta),
      .tail_valid(tail_valid)
  );

endmodule
