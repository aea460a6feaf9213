// Rate recovery and HARQ combining of the load path. A load command fills
// one of two soft buffers from circular-buffer, natural-order or demapped
// symbol input, combined with the HARQ input when asked, and writes the HARQ
// output. The drain then loads that buffer into the engine slot while the
// next job fills the other one.
module tf_rr (
    input clk,
    input rst_n,

    // load command
    input          cmd_valid,
    output         cmd_ready,
    // rate recovery fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input  [743:0] cmd_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [  1:0] cmd_engine,
    input          cmd_slot,
    input          cmd_cancel,

    // DMA client reads
    output         rr_rd_req_valid,
    input          dma_rd_req_ready,
    output [  2:0] rr_rd_req_queue,
    output         rr_rd_req_region,
    output [ 39:0] rr_rd_req_addr,
    output [ 11:0] rr_rd_req_beats,
    input          dma_rd_valid,
    output         rr_rd_ready,
    input  [255:0] dma_rd_data,
    input          dma_rd_last,
    input  [  1:0] dma_rd_status,

    // DMA client writes
    output         rr_wr_req_valid,
    input          dma_wr_req_ready,
    output [  2:0] rr_wr_req_queue,
    output         rr_wr_req_region,
    output [ 39:0] rr_wr_req_addr,
    output [ 11:0] rr_wr_req_beats,
    output         rr_wr_valid,
    input          dma_wr_ready,
    output [255:0] rr_wr_data,
    output [ 31:0] rr_wr_strb,
    output         rr_wr_last,
    input          dma_wr_resp_valid,
    output         rr_wr_resp_ready,
    input  [  1:0] dma_wr_resp_status,

    // demapper load side
    output         dmp_in_valid,
    input          dmp_in_ready,
    output [255:0] dmp_in_symbols,
    output [  2:0] dmp_in_count,
    output [  2:0] dmp_in_modulation,
    output [  1:0] dmp_in_correction,
    output         dmp_in_last,
    input          dmp_out_valid,
    output         dmp_out_ready,
    input  [319:0] dmp_out_llr,
    input  [  5:0] dmp_out_count,
    input          dmp_out_last,

    // engine load ports
    output [  3:0] load_valid,
    input  [  3:0] load_ready,
    output         load_slot,
    output [  2:0] load_bank,
    output [  7:0] load_word,
    output [191:0] load_data,
    output [  3:0] load_tail_valid,
    output [ 95:0] load_tail_data,
    output [  3:0] load_end_valid,
    output         load_end_slot,
    output [  3:0] load_end_status,

    // table verdicts by {engine, slot}
    input [7:0] eng_table_known,
    input [7:0] eng_table_ok,

    // queues
    input [  7:0] qm_abort_mask,
    input [319:0] qm_harq_base
);

  `include "tf_defs.vh"

  localparam [1:0] DRAIN_IDLE = 2'd0;
  localparam [1:0] DRAIN_RUN = 2'd1;
  localparam [1:0] DRAIN_WAIT = 2'd2;

  // fill-side job
  wire         job_idle;
  wire [  2:0] pass_kind;
  wire         pass_start;
  wire         pass_output;
  wire         pass_fold;
  wire [ 15:0] geo_usable;
  wire         fill_combine;
  wire [ 15:0] pass_pulls;
  wire [ 19:0] fill_e;
  wire         fill_stop;
  wire         fill_pass_done;
  wire         fill_idle;
  wire         fill_beat_ready;
  wire         fill_beat_valid;
  wire         fill_from_symbols;
  wire         symbols_start;
  wire         fill_symbols;
  wire [ 18:0] geo_symbols;
  wire [  2:0] fill_modulation;
  wire [  1:0] fill_correction;
  wire         symbols_closed;
  wire         symbols_beat_ready;
  wire         symbols_beat_valid;
  wire         llr_valid;
  wire [255:0] llr_data;
  wire         llr_ready;
  wire         fill_source_ready;
  wire [  8:0] geo_rows;
  wire [ 13:0] geo_kp;
  wire [  4:0] geo_dummies;
  wire [ 13:0] geo_null_limit;
  wire [ 13:0] geo_entries;
  wire [159:0] fill_colperm;
  wire         geo_part;
  wire [  4:0] geo_column;
  wire [  8:0] geo_row;
  wire [ 14:0] geo_position;
  wire [  4:0] geo_lane;
  wire         write_request_push;
  wire [ 55:0] write_request;
  wire         write_request_room;
  wire         job_start;
  wire         pad_enable;
  wire         drain_take;
  wire         fill_buffer;
  wire [  2:0] fill_queue;
  wire [  1:0] fill_engine;
  wire         fill_slot;
  wire [ 10:0] fill_m;
  wire [ 13:0] fill_filler;
  wire [  3:0] fill_status;
  wire [ 12:0] write_owed;
  wire [  1:0] buffer_pending;
  wire [  7:0] buffer_status;
  reg  [  1:0] drain_state;

  assign cmd_ready = cmd_cancel || job_idle;

  tf_rr_job u_job (
      .clk               (clk),
      .rst_n             (rst_n),
      .cmd_valid         (cmd_valid),
      .cmd_cancel        (cmd_cancel),
      .cmd_job           (cmd_job),
      .cmd_engine        (cmd_engine),
      .cmd_slot          (cmd_slot),
      .job_idle          (job_idle),
      .eng_table_known   (eng_table_known),
      .eng_table_ok      (eng_table_ok),
      .qm_abort_mask     (qm_abort_mask),
      .qm_harq_base      (qm_harq_base),
      .rr_rd_req_valid   (rr_rd_req_valid),
      .dma_rd_req_ready  (dma_rd_req_ready),
      .rr_rd_req_queue   (rr_rd_req_queue),
      .rr_rd_req_region  (rr_rd_req_region),
      .rr_rd_req_addr    (rr_rd_req_addr),
      .rr_rd_req_beats   (rr_rd_req_beats),
      .dma_rd_valid      (dma_rd_valid),
      .rr_rd_ready       (rr_rd_ready),
      .dma_rd_last       (dma_rd_last),
      .dma_rd_status     (dma_rd_status),
      .pass_kind         (pass_kind),
      .pass_start        (pass_start),
      .pass_output       (pass_output),
      .pass_fold         (pass_fold),
      .fill_combine      (fill_combine),
      .pass_pulls        (pass_pulls),
      .fill_e            (fill_e),
      .fill_stop         (fill_stop),
      .fill_pass_done    (fill_pass_done),
      .fill_idle         (fill_idle),
      .fill_beat_ready   (fill_beat_ready),
      .fill_beat_valid   (fill_beat_valid),
      .fill_from_symbols (fill_from_symbols),
      .symbols_start     (symbols_start),
      .fill_symbols      (fill_symbols),
      .geo_symbols       (geo_symbols),
      .fill_modulation   (fill_modulation),
      .fill_correction   (fill_correction),
      .symbols_closed    (symbols_closed),
      .symbols_beat_ready(symbols_beat_ready),
      .symbols_beat_valid(symbols_beat_valid),
      .geo_rows          (geo_rows),
      .geo_kp            (geo_kp),
      .geo_dummies       (geo_dummies),
      .geo_null_limit    (geo_null_limit),
      .geo_entries       (geo_entries),
      .fill_colperm      (fill_colperm),
      .geo_part          (geo_part),
      .geo_column        (geo_column),
      .geo_row           (geo_row),
      .geo_position      (geo_position),
      .geo_lane          (geo_lane),
      .geo_usable        (geo_usable),
      .write_request_push(write_request_push),
      .write_request     (write_request),
      .write_request_room(write_request_room),
      .writes_quiet      ((write_owed == 13'd0) && !buffer_pending[fill_buffer]),
      .job_start         (job_start),
      .pad_enable        (pad_enable),
      .drain_idle        (drain_state == DRAIN_IDLE),
      .drain_take        (drain_take),
      .fill_buffer       (fill_buffer),
      .fill_queue        (fill_queue),
      .fill_engine       (fill_engine),
      .fill_slot         (fill_slot),
      .fill_m            (fill_m),
      .fill_filler       (fill_filler),
      .fill_status       (fill_status)
  );

  // symbol input through the demapper
  tf_rr_symbols u_symbols (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (symbols_start),
      .job_symbols      (fill_symbols),
      .symbol_total     (geo_symbols),
      .modulation       (fill_modulation),
      .correction       (fill_correction),
      .stop             (fill_stop),
      .take             (fill_from_symbols),
      .closed           (symbols_closed),
      .beat_valid       (symbols_beat_valid),
      .beat_ready       (symbols_beat_ready),
      .beat_data        (dma_rd_data),
      .dmp_in_valid     (dmp_in_valid),
      .dmp_in_ready     (dmp_in_ready),
      .dmp_in_symbols   (dmp_in_symbols),
      .dmp_in_count     (dmp_in_count),
      .dmp_in_modulation(dmp_in_modulation),
      .dmp_in_correction(dmp_in_correction),
      .dmp_in_last      (dmp_in_last),
      .dmp_out_valid    (dmp_out_valid),
      .dmp_out_ready    (dmp_out_ready),
      .dmp_out_llr      (dmp_out_llr),
      .dmp_out_count    (dmp_out_count),
      .dmp_out_last     (dmp_out_last),
      .llr_valid        (llr_valid),
      .llr_ready        (llr_ready),
      .llr_data         (llr_data)
  );

  // fill pipeline
  wire          write_fifo_room;
  wire          fill_out_valid;
  wire [ 255:0] fill_out_data;
  wire [  31:0] fill_out_strb;
  wire [  26:0] fill_read_enable;
  wire [ 188:0] fill_read_address;
  wire [1727:0] fill_read_data;
  wire [  26:0] fill_write_enable;
  wire [ 188:0] fill_write_address;
  wire [1727:0] fill_write_data;

  // LLR beats in a symbol fill pass, else read beats
  assign llr_ready = fill_from_symbols && fill_source_ready;
  assign fill_beat_ready = !fill_from_symbols && fill_source_ready;

  tf_rr_fill u_fill (
      .clk              (clk),
      .rst_n            (rst_n),
      .pass_start       (pass_start),
      .pass_kind        (pass_kind),
      .pass_output      (pass_output),
      .pass_fold        (pass_fold),
      .pass_combine     (fill_combine),
      .pass_pulls       (pass_pulls),
      .pass_limit       (fill_e),
      .stop             (fill_stop),
      .pass_done        (fill_pass_done),
      .fill_idle        (fill_idle),
      .rows             (geo_rows),
      .kp               (geo_kp),
      .dummies          (geo_dummies),
      .null_limit       (geo_null_limit),
      .entries          (geo_entries),
      .colperm          (fill_colperm),
      .first_part       (geo_part),
      .first_column     (geo_column),
      .first_row        (geo_row),
      .first_position   (geo_position),
      .first_lane       (geo_lane),
      .usable           (geo_usable),
      .beat_valid       (fill_from_symbols ? (llr_valid && !fill_stop) : fill_beat_valid),
      .beat_ready       (fill_source_ready),
      .beat_data        (fill_from_symbols ? llr_data : dma_rd_data),
      .out_room         (write_fifo_room),
      .out_valid        (fill_out_valid),
      .out_data         (fill_out_data),
      .out_strb         (fill_out_strb),
      .buf_read_enable  (fill_read_enable),
      .buf_read_address (fill_read_address),
      .buf_read_data    (fill_read_data),
      .buf_write_enable (fill_write_enable),
      .buf_write_address(fill_write_address),
      .buf_write_data   (fill_write_data)
  );

  // HARQ output writes
  tf_rr_harq u_harq (
      .clk               (clk),
      .rst_n             (rst_n),
      .request_push      (write_request_push),
      .request           (write_request),
      .request_room      (write_request_room),
      .beat_valid        (fill_out_valid),
      .beat_data         (fill_out_data),
      .beat_strb         (fill_out_strb),
      .beat_room         (write_fifo_room),
      .pad_enable        (pad_enable),
      .job_start         (job_start),
      .fill_buffer       (fill_buffer),
      .write_owed        (write_owed),
      .buffer_pending    (buffer_pending),
      .buffer_status     (buffer_status),
      .rr_wr_req_valid   (rr_wr_req_valid),
      .dma_wr_req_ready  (dma_wr_req_ready),
      .rr_wr_req_queue   (rr_wr_req_queue),
      .rr_wr_req_region  (rr_wr_req_region),
      .rr_wr_req_addr    (rr_wr_req_addr),
      .rr_wr_req_beats   (rr_wr_req_beats),
      .rr_wr_valid       (rr_wr_valid),
      .dma_wr_ready      (dma_wr_ready),
      .rr_wr_data        (rr_wr_data),
      .rr_wr_strb        (rr_wr_strb),
      .rr_wr_last        (rr_wr_last),
      .dma_wr_resp_valid (dma_wr_resp_valid),
      .rr_wr_resp_ready  (rr_wr_resp_ready),
      .dma_wr_resp_status(dma_wr_resp_status)
  );

  // drain side job
  reg [2:0] drain_queue;
  reg [1:0] drain_engine;
  reg drain_slot;
  reg drain_buffer;
  reg [10:0] drain_m;
  reg [13:0] drain_filler;
  reg [8:0] drain_rows;
  reg [4:0] drain_dummies;
  reg [3:0] drain_status;
  reg drain_cancelled;
  reg drain_start;
  reg drain_end;
  wire drain_busy;

  wire cmd_match_drain = cmd_valid && cmd_cancel && (drain_state != DRAIN_IDLE) &&
      !drain_cancelled && (cmd_engine == drain_engine) && (cmd_slot == drain_slot);
  wire drain_abort = (drain_state != DRAIN_IDLE) && qm_abort_mask[drain_queue];
  wire drain_stop = (drain_status != TF_STATUS_OK) || drain_cancelled || drain_abort ||
      cmd_match_drain;
  wire [3:0] drain_final = (drain_status != TF_STATUS_OK) ? drain_status :
      buffer_status[4*drain_buffer+:4];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_state     <= DRAIN_IDLE;
      drain_queue     <= 3'd0;
      drain_engine    <= 2'd0;
      drain_slot      <= 1'b0;
      drain_buffer    <= 1'b0;
      drain_m         <= 11'd0;
      drain_filler    <= 14'd0;
      drain_rows      <= 9'd0;
      drain_dummies   <= 5'd0;
      drain_status    <= TF_STATUS_OK;
      drain_cancelled <= 1'b0;
      drain_start     <= 1'b0;
      drain_end       <= 1'b0;
    end else begin
      drain_start <= 1'b0;
      drain_end   <= 1'b0;
      if (drain_abort && drain_status == TF_STATUS_OK) begin
        drain_status <= TF_STATUS_ABORTED;
      end
      if (cmd_match_drain) begin
        drain_cancelled <= 1'b1;
      end

      case (drain_state)
        DRAIN_IDLE: begin
          if (drain_take) begin
            drain_queue     <= fill_queue;
            drain_engine    <= fill_engine;
            drain_slot      <= fill_slot;
            drain_buffer    <= fill_buffer;
            drain_m         <= fill_m;
            drain_filler    <= fill_filler;
            drain_rows      <= geo_rows;
            drain_dummies   <= geo_dummies;
            drain_status    <= fill_status;
            drain_cancelled <= 1'b0;
            drain_start     <= (fill_status == TF_STATUS_OK);
            drain_state     <= DRAIN_RUN;
          end
        end

        DRAIN_RUN: begin
          if (!drain_start && !drain_busy) begin
            drain_state <= DRAIN_WAIT;
          end
        end

        DRAIN_WAIT: begin
          if (!buffer_pending[drain_buffer]) begin
            drain_end   <= !drain_cancelled && !cmd_match_drain;
            drain_state <= DRAIN_IDLE;
          end
        end

        default: drain_state <= DRAIN_IDLE;
      endcase
    end
  end

  reg [3:0] drain_end_status;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_end_status <= TF_STATUS_OK;
    end else if (drain_state == DRAIN_WAIT) begin
      drain_end_status <= drain_final;
    end
  end

  assign load_end_valid  = drain_end ? (4'd1 << drain_engine) : 4'd0;
  assign load_end_slot   = drain_slot;
  assign load_end_status = drain_end_status;

  // drain pipeline
  wire [  26:0] drain_read_enable;
  wire [ 188:0] drain_read_address;
  wire [1727:0] drain_read_data;

  tf_rr_drain u_drain (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (drain_start),
      .stop            (drain_stop),
      .subblock_length (drain_m),
      .rows            (drain_rows),
      .dummies         (drain_dummies),
      .filler          (drain_filler),
      .engine          (drain_engine),
      .slot            (drain_slot),
      .drain_busy      (drain_busy),
      .buf_read_enable (drain_read_enable),
      .buf_read_address(drain_read_address),
      .buf_read_data   (drain_read_data),
      .load_valid      (load_valid),
      .load_ready      (load_ready),
      .load_slot       (load_slot),
      .load_bank       (load_bank),
      .load_word       (load_word),
      .load_data       (load_data),
      .load_tail_valid (load_tail_valid),
      .load_tail_data  (load_tail_data)
  );

  // ping-pong soft buffers
  wire [1727:0] buffer_read_data[0:1];

  genvar buffer;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_buffer
      wire buffer_fill = (fill_buffer == buffer);

      tf_rr_buffer u_buffer (
          .clk          (clk),
          .rst_n        (rst_n),
          .read_enable  (buffer_fill ? fill_read_enable : drain_read_enable),
          .read_address (buffer_fill ? fill_read_address : drain_read_address),
          .read_data    (buffer_read_data[buffer]),
          .write_enable (buffer_fill ? fill_write_enable : 27'd0),
          .write_address(fill_write_address),
          .write_data   (fill_write_data)
      );
    end
  endgenerate

  assign fill_read_data  = buffer_read_data[fill_buffer];
  assign drain_read_data = buffer_read_data[!fill_buffer];

endmodule
