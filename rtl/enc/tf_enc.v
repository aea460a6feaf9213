// Turbo encoder unit. A job reads its K information bits, and in table mode
// its interleaver table, runs both constituent encoders eight bits a cycle
// and writes E rate-matched bits from the circular buffer. Writes wait for
// the permutation verdict, so a job that ends with TABLE writes nothing.
// After a fault or an abort no new request is issued, and the end report
// waits until every read has drained and every write has its response.
module tf_enc #(
    parameter JOB_WIDTH = 744
) (
    input clk,
    input rst_n,

    // job from the scheduler
    input                  job_valid,
    output                 job_ready,
    input  [JOB_WIDTH-1:0] job_word,
    output                 unit_busy,

    // DMA client read port
    output         enc_rd_req_valid,
    input          dma_rd_req_ready,
    output [  2:0] enc_rd_req_queue,
    output         enc_rd_req_region,
    output [ 39:0] enc_rd_req_addr,
    output [ 11:0] enc_rd_req_beats,
    input          dma_rd_valid,
    output         enc_rd_ready,
    input  [255:0] dma_rd_data,
    input          dma_rd_last,
    input  [  1:0] dma_rd_status,

    // DMA client write port
    output         enc_wr_req_valid,
    input          dma_wr_req_ready,
    output [  2:0] enc_wr_req_queue,
    output         enc_wr_req_region,
    output [ 39:0] enc_wr_req_addr,
    output [ 11:0] enc_wr_req_beats,
    output         enc_wr_valid,
    input          dma_wr_ready,
    output [255:0] enc_wr_data,
    output [ 31:0] enc_wr_strb,
    output         enc_wr_last,
    input          dma_wr_resp_valid,
    output         enc_wr_resp_ready,
    input  [  1:0] dma_wr_resp_status,

    // end report
    output        end_valid,
    input         end_ready,
    output [ 6:0] end_handle,
    output [ 3:0] end_status,
    output [ 4:0] end_half_iterations,
    output [31:0] end_cycles,
    output [31:0] end_used_cycles,

    input [7:0] qm_abort_mask
);

  `include "tf_defs.vh"

  localparam DESC = TF_JOB_DESC_LSB;
  localparam SET = TF_JOB_SET_LSB;
  localparam BEAT_WIDTH = TF_AXI_DATA_WIDTH;
  localparam BEATS_WIDTH = 13;
  localparam [BEATS_WIDTH-1:0] PIECE_BEATS = 13'd1024;
  localparam PENDING_WIDTH = 4;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_SETUP = 3'd1;
  localparam [2:0] STATE_RUN = 3'd2;
  localparam [2:0] STATE_DRAIN = 3'd3;
  localparam [2:0] STATE_END = 3'd4;

  localparam [1:0] READ_NONE = 2'd0;
  localparam [1:0] READ_INPUT = 2'd1;
  localparam [1:0] READ_TABLE = 2'd2;

  reg  [                    2:0] enc_state;

  // Job fields
  reg  [TF_JOB_HANDLE_WIDTH-1:0] job_handle;
  reg                            job_code;
  reg                            job_table;
  reg  [         TF_K_WIDTH-1:0] job_k;
  reg  [         TF_K_WIDTH-1:0] job_filler;
  reg  [         TF_E_WIDTH-1:0] job_e;
  reg  [        TF_K0_WIDTH-1:0] job_k0;
  reg  [         TF_K_WIDTH-1:0] job_f1;
  reg  [         TF_K_WIDTH-1:0] job_f2;
  reg  [  TF_AXI_ADDR_WIDTH-1:0] job_input_addr;
  reg  [  TF_AXI_ADDR_WIDTH-1:0] job_output_addr;
  reg  [  TF_AXI_ADDR_WIDTH-1:0] job_table_addr;
  reg  [                  159:0] job_colperm;
  reg  [                   31:0] job_cycles;

  // Faults, first one wins
  reg                            fault;
  reg  [    TF_STATUS_WIDTH-1:0] fault_status;

  // Reads
  reg  [                    1:0] read_request;
  reg                            read_shown;
  reg                            write_shown;
  reg  [      PENDING_WIDTH-1:0] reads_pending;
  reg  [                    5:0] input_beats_left;
  reg                            input_done;

  // Permutation verdict
  reg                            verdict_ready;

  // Writes
  reg  [        BEATS_WIDTH-1:0] write_unrequested;
  reg  [        BEATS_WIDTH-1:0] write_requested;
  reg                            write_request_valid;
  reg  [        BEATS_WIDTH-1:0] write_request_beats;
  reg  [        BEATS_WIDTH-1:0] piece_left;
  reg  [      PENDING_WIDTH-1:0] responses_pending;
  reg                            beat_valid_q;
  reg  [         BEAT_WIDTH-1:0] beat_data_q;
  reg  [  TF_AXI_STRB_WIDTH-1:0] beat_strb_q;
  reg                            beat_last_q;
  reg  [  TF_AXI_STRB_WIDTH-1:0] final_strobe;

  wire                           job_take;
  wire                           stop_now;
  wire                           abort_hit;
  wire [                    8:0] rows;
  // sums of which a shift keeps only the high bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         TF_K_WIDTH-1:0] rows_bits;
  wire [         TF_K_WIDTH-1:0] input_bits;
  wire [         TF_K_WIDTH-1:0] table_bits;
  wire [           TF_E_WIDTH:0] output_bytes;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                    4:0] dummies;
  wire                           read_input_beat;
  wire                           read_table_beat;
  wire                           read_beat_fault;
  wire                           core_table_take;
  wire                           core_encode_done;
  wire [                    3:0] core_tail_d0;
  wire [                    3:0] core_tail_d1;
  wire [                    3:0] core_tail_d2;
  wire                           core_table_fault;
  wire                           core_table_verified;
  wire                           match_read;
  wire [                    5:0] match_d0_address0;
  wire [                    5:0] match_d0_address1;
  wire [                    5:0] match_parity_address;
  wire [         BEAT_WIDTH-1:0] match_d0_data0;
  wire [         BEAT_WIDTH-1:0] match_d0_data1;
  wire [         BEAT_WIDTH-1:0] match_d1_data;
  wire [         BEAT_WIDTH-1:0] match_d2_data;
  wire                           match_ready;
  wire                           pack_advance;
  wire                           pack_done;
  wire                           chunk_valid;
  wire [                   15:0] chunk_bits;
  wire [                   15:0] chunk_mask;
  wire                           pack_beat_valid;
  wire                           pack_beat_ready;
  wire [         BEAT_WIDTH-1:0] pack_beat_data;
  wire                           pack_beat_final;
  wire                           check_busy;
  wire                           check_done;
  wire                           check_permutation;
  wire                           beat_load;
  wire                           write_quiet;
  wire                           read_quiet;
  wire                           setup;
  wire [        BEATS_WIDTH-1:0] total_beats;
  wire [                    5:0] input_beats;
  wire [   TF_DMA_LEN_WIDTH-1:0] table_beats;

  assign setup = (enc_state == STATE_SETUP);
  assign job_take = job_valid && job_ready;
  assign job_ready = (enc_state == STATE_IDLE);
  assign unit_busy = (enc_state != STATE_IDLE);
  assign abort_hit = qm_abort_mask[job_handle[TF_HANDLE_QUEUE_LSB+:TF_QUEUE_WIDTH]];

  // Matrix rows and dummies
  assign rows_bits = job_k + 14'd35;
  assign rows = rows_bits[TF_K_WIDTH-1:5];
  assign dummies = 5'd28 - job_k[4:0];
  assign total_beats = {1'b0, job_e[TF_E_WIDTH-1:8]} + {12'd0, job_e[7:0] != 8'd0};
  assign output_bytes = {1'b0, job_e} + 21'd7;

  // Job intake
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_state       <= STATE_IDLE;
      job_handle      <= {TF_JOB_HANDLE_WIDTH{1'b0}};
      job_code        <= TF_CODE_LTE;
      job_table       <= TF_ILV_QPP;
      job_k           <= {TF_K_WIDTH{1'b0}};
      job_filler      <= {TF_K_WIDTH{1'b0}};
      job_e           <= {TF_E_WIDTH{1'b0}};
      job_k0          <= {TF_K0_WIDTH{1'b0}};
      job_f1          <= {TF_K_WIDTH{1'b0}};
      job_f2          <= {TF_K_WIDTH{1'b0}};
      job_input_addr  <= {TF_AXI_ADDR_WIDTH{1'b0}};
      job_output_addr <= {TF_AXI_ADDR_WIDTH{1'b0}};
      job_table_addr  <= {TF_AXI_ADDR_WIDTH{1'b0}};
      job_colperm     <= 160'd0;
      job_cycles      <= 32'd0;
    end else begin
      if (enc_state != STATE_IDLE && enc_state != STATE_END) begin
        job_cycles <= job_cycles + 32'd1;
      end
      case (enc_state)
        STATE_IDLE: begin
          if (job_take) begin
            job_handle <= job_word[TF_JOB_HANDLE_LSB+:TF_JOB_HANDLE_WIDTH];
            job_code <= job_word[DESC+TF_D0_CODE_BIT];
            job_table <= job_word[DESC+TF_D0_ILV_BIT];
            job_k <= job_word[DESC+32*TF_DW_K+:TF_K_WIDTH];
            job_filler <= job_word[DESC+32*TF_DW_K+TF_D1_FILLER_LSB+:TF_K_WIDTH];
            job_e <= job_word[DESC+32*TF_DW_E+:TF_E_WIDTH];
            job_k0 <= job_word[DESC+32*TF_DW_K0+:TF_K0_WIDTH];
            job_f1 <= job_word[DESC+32*TF_DW_QPP+:TF_K_WIDTH];
            job_f2 <= job_word[DESC+32*TF_DW_QPP+TF_QPP_F2_LSB+:TF_K_WIDTH];
            job_input_addr <= {
              job_word[DESC+32*TF_DW_IN_HI+:8], job_word[DESC+32*TF_DW_IN_LO+5+:27], 5'd0
            };
            job_output_addr <= {
              job_word[DESC+32*TF_DW_OUT_HI+:8], job_word[DESC+32*TF_DW_OUT_LO+5+:27], 5'd0
            };
            job_table_addr <= {
              job_word[DESC+32*TF_DW_TABLE_HI+:8], job_word[DESC+32*TF_DW_TABLE_LO+5+:27], 5'd0
            };
            job_colperm <= job_word[SET+TF_SET_COLPERM_LSB+:160];
            job_cycles <= 32'd1;
            enc_state <= STATE_SETUP;
          end
        end

        STATE_SETUP: enc_state <= STATE_RUN;

        STATE_RUN: begin
          if (fault) begin
            enc_state <= STATE_DRAIN;
          end else if (pack_done && write_quiet && read_quiet && !check_busy) begin
            enc_state <= STATE_END;
          end
        end

        STATE_DRAIN: begin
          if (write_quiet && read_quiet && !check_busy) begin
            enc_state <= STATE_END;
          end
        end

        STATE_END: begin
          if (end_ready) begin
            enc_state <= STATE_IDLE;
          end
        end

        default: enc_state <= STATE_IDLE;
      endcase
    end
  end

  // Faults
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault         <= 1'b0;
      fault_status  <= TF_STATUS_OK;
      verdict_ready <= 1'b0;
    end else if (enc_state == STATE_IDLE) begin
      fault         <= 1'b0;
      fault_status  <= TF_STATUS_OK;
      verdict_ready <= 1'b0;
    end else if (setup && abort_hit) begin
      fault        <= 1'b1;
      fault_status <= TF_STATUS_ABORTED;
    end else if (enc_state == STATE_RUN && !fault) begin
      if (read_beat_fault) begin
        fault        <= 1'b1;
        fault_status <= (dma_rd_status == TF_DMA_STATUS_REGION) ? TF_STATUS_WINDOW : TF_STATUS_BUS;
      end else if (dma_wr_resp_valid && dma_wr_resp_status != TF_DMA_STATUS_OK) begin
        fault <= 1'b1;
        fault_status <= (dma_wr_resp_status == TF_DMA_STATUS_REGION) ? TF_STATUS_WINDOW :
            TF_STATUS_BUS;
      end else if ((job_table == TF_ILV_QPP && check_done && !check_permutation) ||
                   (job_table == TF_ILV_TABLE && core_table_fault)) begin
        fault        <= 1'b1;
        fault_status <= TF_STATUS_TABLE;
      end else if (abort_hit) begin
        fault        <= 1'b1;
        fault_status <= TF_STATUS_ABORTED;
      end else if ((job_table == TF_ILV_QPP && check_done) ||
                   (job_table == TF_ILV_TABLE && core_table_verified)) begin
        verdict_ready <= 1'b1;
      end
    end
  end

  // Read requests, input then table. We withdraw a request that has not yet
  // been shown when the job stops in the cycle it would appear, so an abort is
  // never followed by a new request. A shown request stays until it is taken.
  assign stop_now = fault || abort_hit;
  assign enc_rd_req_valid = (read_request != READ_NONE) && (read_shown || !stop_now);
  assign enc_rd_req_queue = job_handle[TF_HANDLE_QUEUE_LSB+:TF_QUEUE_WIDTH];
  assign enc_rd_req_region = TF_DMA_REGION_WINDOW;
  assign enc_rd_req_addr = (read_request == READ_TABLE) ? job_table_addr : job_input_addr;

  assign input_bits = job_k + 14'd255;
  assign input_beats = input_bits[TF_K_WIDTH-1:8];
  assign table_bits = job_k + 14'd15;
  assign table_beats = {2'b00, table_bits[TF_K_WIDTH-1:4]};
  assign enc_rd_req_beats = (read_request == READ_TABLE) ? table_beats : {6'd0, input_beats};

  assign read_input_beat = dma_rd_valid && (input_beats_left != 6'd0);
  assign read_table_beat = dma_rd_valid && (input_beats_left == 6'd0);
  assign read_beat_fault = dma_rd_valid && enc_rd_ready && (dma_rd_status != TF_DMA_STATUS_OK);
  assign enc_rd_ready = fault || !read_table_beat || (dma_rd_status != TF_DMA_STATUS_OK) ||
      core_table_take;
  assign read_quiet = (read_request == READ_NONE) && (reads_pending == {PENDING_WIDTH{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_request     <= READ_NONE;
      read_shown       <= 1'b0;
      reads_pending    <= {PENDING_WIDTH{1'b0}};
      input_beats_left <= 6'd0;
      input_done       <= 1'b0;
    end else begin
      input_done <= 1'b0;
      read_shown <= enc_rd_req_valid && !dma_rd_req_ready;
      if (setup) begin
        read_request     <= abort_hit ? READ_NONE : READ_INPUT;
        input_beats_left <= input_beats;
      end else if (enc_rd_req_valid && dma_rd_req_ready) begin
        read_request <= (read_request == READ_INPUT && job_table == TF_ILV_TABLE && !stop_now) ?
            READ_TABLE : READ_NONE;
      end else if (!read_shown && stop_now) begin
        read_request <= READ_NONE;
      end
      if (read_input_beat && enc_rd_ready) begin
        input_beats_left <= input_beats_left - 6'd1;
        input_done <= (input_beats_left == 6'd1) && !fault && dma_rd_status == TF_DMA_STATUS_OK;
      end
      case ({
        enc_rd_req_valid && dma_rd_req_ready, dma_rd_valid && enc_rd_ready && dma_rd_last
      })
        2'b10:   reads_pending <= reads_pending + 1'b1;
        2'b01:   reads_pending <= reads_pending - 1'b1;
        default: ;
      endcase
    end
  end

  // Encode datapath
  tf_enc_core u_core (
      .clk                 (clk),
      .rst_n               (rst_n),
      .core_start          (setup),
      .core_code           (job_code),
      .core_table_mode     (job_table),
      .core_k              (job_k),
      .core_filler         (job_filler),
      .core_f1             (job_f1),
      .core_f2             (job_f2),
      .core_shift_select   (dummies[4:3]),
      .core_stop           (fault),
      .core_input_valid    (read_input_beat && !fault && dma_rd_status == TF_DMA_STATUS_OK),
      .core_input_data     (dma_rd_data),
      .core_input_done     (input_done),
      .core_table_valid    (read_table_beat && !fault && dma_rd_status == TF_DMA_STATUS_OK),
      .core_table_data     (dma_rd_data),
      .core_table_take     (core_table_take),
      .core_encode_done    (core_encode_done),
      .core_tail_d0        (core_tail_d0),
      .core_tail_d1        (core_tail_d1),
      .core_tail_d2        (core_tail_d2),
      .core_table_verify   (core_encode_done),
      .core_table_fault    (core_table_fault),
      .core_table_verified (core_table_verified),
      .match_read          (match_read),
      .match_d0_address0   (match_d0_address0),
      .match_d0_address1   (match_d0_address1),
      .match_parity_address(match_parity_address),
      .match_d0_data0      (match_d0_data0),
      .match_d0_data1      (match_d0_data1),
      .match_d1_data       (match_d1_data),
      .match_d2_data       (match_d2_data)
  );

  tf_qpp_check u_qpp_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .check_start      (setup && job_table == TF_ILV_QPP && !abort_hit),
      .check_k          (job_k),
      .check_f1         (job_f1),
      .check_f2         (job_f2),
      .check_busy       (check_busy),
      .check_done       (check_done),
      .check_permutation(check_permutation)
  );

  // Rate matching
  tf_enc_match u_match (
      .clk                 (clk),
      .rst_n               (rst_n),
      .match_setup         (setup),
      .match_rows          (rows),
      .match_dummies       (dummies),
      .match_filler        (job_filler),
      .match_k0            (job_k0),
      .match_colperm       (job_colperm),
      .match_tail_d0       (core_tail_d0),
      .match_tail_d1       (core_tail_d1),
      .match_tail_d2       (core_tail_d2),
      .match_ready         (match_ready),
      .match_run           (core_encode_done && match_ready),
      .match_stop          (fault || pack_done),
      .match_advance       (pack_advance),
      .match_read          (match_read),
      .match_d0_address0   (match_d0_address0),
      .match_d0_address1   (match_d0_address1),
      .match_parity_address(match_parity_address),
      .match_d0_data0      (match_d0_data0),
      .match_d0_data1      (match_d0_data1),
      .match_d1_data       (match_d1_data),
      .match_d2_data       (match_d2_data),
      .chunk_valid         (chunk_valid),
      .chunk_bits          (chunk_bits),
      .chunk_mask          (chunk_mask)
  );

  tf_enc_pack u_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .pack_start  (setup),
      .pack_length (job_e),
      .pack_stop   (fault),
      .pack_advance(pack_advance),
      .pack_done   (pack_done),
      .chunk_valid (chunk_valid),
      .chunk_bits  (chunk_bits),
      .chunk_mask  (chunk_mask),
      .beat_valid  (pack_beat_valid),
      .beat_ready  (pack_beat_ready),
      .beat_data   (pack_beat_data),
      .beat_final  (pack_beat_final)
  );

  // Write requests after the verdict
  assign enc_wr_req_valid = write_request_valid && (write_shown || !stop_now);
  assign enc_wr_req_queue = job_handle[TF_HANDLE_QUEUE_LSB+:TF_QUEUE_WIDTH];
  assign enc_wr_req_region = TF_DMA_REGION_WINDOW;
  assign enc_wr_req_addr = job_output_addr + {22'd0, write_requested, 5'd0};
  assign enc_wr_req_beats = write_request_beats[TF_DMA_LEN_WIDTH-1:0];
  assign enc_wr_resp_ready = 1'b1;

  // Beats through one register, no strobes after a fault
  assign beat_load = (piece_left != {BEATS_WIDTH{1'b0}}) && (fault || pack_beat_valid) &&
      (!beat_valid_q || dma_wr_ready);
  assign pack_beat_ready = beat_load && !fault;

  assign enc_wr_valid = beat_valid_q;
  assign enc_wr_data = beat_data_q;
  assign enc_wr_strb = beat_strb_q;
  assign enc_wr_last = beat_last_q;

  assign write_quiet = !write_request_valid && (piece_left == {BEATS_WIDTH{1'b0}}) &&
      !beat_valid_q && (responses_pending == {PENDING_WIDTH{1'b0}}) &&
      (fault || write_unrequested == {BEATS_WIDTH{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_unrequested   <= {BEATS_WIDTH{1'b0}};
      write_requested     <= {BEATS_WIDTH{1'b0}};
      write_request_valid <= 1'b0;
      write_shown         <= 1'b0;
      write_request_beats <= {BEATS_WIDTH{1'b0}};
      piece_left          <= {BEATS_WIDTH{1'b0}};
      responses_pending   <= {PENDING_WIDTH{1'b0}};
      beat_valid_q        <= 1'b0;
      beat_last_q         <= 1'b0;
      final_strobe        <= {TF_AXI_STRB_WIDTH{1'b0}};
    end else begin
      write_shown <= enc_wr_req_valid && !dma_wr_req_ready;
      if (setup) begin
        write_unrequested <= total_beats;
        write_requested <= {BEATS_WIDTH{1'b0}};
        final_strobe      <= ~({TF_AXI_STRB_WIDTH{1'b1}} << output_bytes[7:3]) |
            {TF_AXI_STRB_WIDTH{output_bytes[7:3] == 5'd0}};
      end else if (write_request_valid) begin
        if (enc_wr_req_valid && dma_wr_req_ready) begin
          write_request_valid <= 1'b0;
          write_unrequested   <= write_unrequested - write_request_beats;
          write_requested     <= write_requested + write_request_beats;
        end else if (!write_shown && stop_now) begin
          write_request_valid <= 1'b0;
        end
      end else if (enc_state == STATE_RUN && !stop_now && verdict_ready &&
                   piece_left == {BEATS_WIDTH{1'b0}} &&
                   write_unrequested != {BEATS_WIDTH{1'b0}}) begin
        write_request_valid <= 1'b1;
        write_request_beats <= (write_unrequested > PIECE_BEATS) ? PIECE_BEATS : write_unrequested;
      end

      case ({
        enc_wr_req_valid && dma_wr_req_ready, dma_wr_resp_valid
      })
        2'b10:   responses_pending <= responses_pending + 1'b1;
        2'b01:   responses_pending <= responses_pending - 1'b1;
        default: ;
      endcase

      if (enc_wr_req_valid && dma_wr_req_ready) begin
        piece_left <= write_request_beats;
      end else if (beat_load) begin
        piece_left <= piece_left - 1'b1;
      end

      if (beat_load) begin
        beat_valid_q <= 1'b1;
        beat_last_q  <= (piece_left == {{(BEATS_WIDTH - 1) {1'b0}}, 1'b1});
      end else if (dma_wr_ready) begin
        beat_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_load) begin
      beat_data_q <= fault ? {BEAT_WIDTH{1'b0}} : pack_beat_data;
      beat_strb_q <= fault ? {TF_AXI_STRB_WIDTH{1'b0}} :
          (pack_beat_final ? final_strobe : {TF_AXI_STRB_WIDTH{1'b1}});
    end
  end

  // End report
  assign end_valid = (enc_state == STATE_END);
  assign end_handle = job_handle;
  assign end_status = fault ? fault_status : TF_STATUS_OK;
  assign end_half_iterations = 5'd0;
  assign end_cycles = fault ? 32'd0 : job_cycles;
  assign end_used_cycles = job_cycles;

endmodule
