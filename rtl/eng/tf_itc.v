// Half-iteration control of one engine. Every half-iteration ends at a
// barrier (the MAP units done, the write network and the result writes idle).
// At the barrier we take the stability verdict and, when the CRC is in use,
// start the next half-iteration speculatively while the CRC scanner reads the
// decisions just written. A passing verdict ends the job at once and the
// speculative half-iteration only drains, because the MAP units cannot be
// stopped mid-run.
module tf_itc (
    input clk,
    input rst_n,

    // job settings
    input        itc_job_start,
    input [ 4:0] job_half_cap,
    input [ 1:0] job_et_mode,
    input        job_check,
    input [13:0] job_k,
    input [23:0] job_crc_poly,
    input [ 4:0] job_crc_length,
    input [23:0] job_crc_init,
    input        job_abort,

    // half-iteration start and barrier
    input            half_hold,
    input            stall,
    output reg       itc_half_start,
    output reg [4:0] itc_half,
    input            map_done,
    input            ilv_idle,
    input            result_idle,
    input            ilv_perm_known,
    input            ilv_perm_error,
    input            result_changed,

    // CRC reads
    output            itc_crc_read,
    output     [ 9:0] itc_crc_chunk,
    output reg [ 4:0] itc_crc_half,
    input      [15:0] crc_data,

    // job end
    output reg        itc_end_valid,
    input             itc_end_ready,
    output reg [ 1:0] itc_end_kind,
    output reg [ 4:0] itc_end_half,
    output reg        itc_end_crc_fail,
    output reg [31:0] itc_end_cycles,
    output            itc_idle,
    output            itc_release_wait
);

  `include "tf_defs.vh"

  localparam END_DONE = 2'd0;
  localparam END_TABLE = 2'd1;
  localparam END_ABORT = 2'd2;

  localparam STATE_IDLE = 3'd0;
  localparam STATE_START = 3'd1;
  localparam STATE_RUN = 3'd2;
  localparam STATE_FINAL = 3'd3;
  localparam STATE_DRAIN = 3'd4;

  // The idle flags must hold this long after map_done to cover the pipelines
  // from the MAP outputs to the idle flags of tf_ilv and the result writes.
  localparam SETTLE_CYCLES = 3'd4;

  reg  [ 2:0] itc_state;
  reg         itc_map_finished;
  reg  [ 2:0] itc_settle;
  reg         itc_pending;
  reg  [ 4:0] itc_pending_half;
  reg         itc_pending_stable;
  reg         itc_counting;
  reg  [31:0] itc_cycles;
  reg         itc_crc_start;

  wire        crc_busy;
  wire        crc_done;
  wire        crc_pass;

  wire        crc_on = job_et_mode[0] && (job_crc_length != 5'd0);
  wire [ 4:0] crc_length_clamped = (job_crc_length > 5'd24) ? 5'd24 : job_crc_length;
  wire        barrier = itc_map_finished && (itc_settle == SETTLE_CYCLES);
  wire        half_stable = (itc_half >= 5'd3) && !result_changed;
  wire        stable_pass = (job_et_mode == TF_ET_STABLE) && half_stable;
  wire        last_half = (itc_half == job_half_cap);
  wire        pending_pass = crc_pass && (job_et_mode != TF_ET_BOTH || itc_pending_stable);
  wire        pending_stop = pending_pass || (itc_pending_half == job_half_cap);
  wire        end_free = !itc_end_valid || itc_end_ready;

  // A QPP job must not end OK or CRC_FAIL before tf_ilv has judged its pair.
  // The verdict comes with the table built in half-iteration 1, before its
  // barrier, so a job with a good pair never waits for it.
  wire        pair_known = !job_check || ilv_perm_known;
  wire        pair_bad = job_check && ilv_perm_known && ilv_perm_error;

  assign itc_idle = (itc_state == STATE_IDLE) && !itc_end_valid && !itc_pending;

  // A half-iteration that waits for tf_out to release the copy of the job
  // before is not counted in this job's cycles. tf_out counts the wait to the
  // job whose results hold the copy.
  assign itc_release_wait = itc_counting && (itc_state == STATE_START) && half_hold && !job_abort;

  // barrier tracking
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itc_map_finished <= 1'b0;
      itc_settle <= 3'd0;
    end else if (itc_state == STATE_START) begin
      itc_map_finished <= 1'b0;
      itc_settle <= 3'd0;
    end else begin
      if (map_done && !stall) begin
        itc_map_finished <= 1'b1;
      end
      if (!itc_map_finished || !ilv_idle || !result_idle) begin
        itc_settle <= 3'd0;
      end else if (itc_settle != SETTLE_CYCLES) begin
        itc_settle <= itc_settle + 3'd1;
      end
    end
  end

  // sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itc_state <= STATE_IDLE;
      itc_half <= 5'd0;
      itc_half_start <= 1'b0;
      itc_pending <= 1'b0;
      itc_pending_half <= 5'd0;
      itc_pending_stable <= 1'b0;
      itc_crc_start <= 1'b0;
      itc_crc_half <= 5'd0;
      itc_counting <= 1'b0;
      itc_cycles <= 32'd0;
      itc_end_valid <= 1'b0;
      itc_end_kind <= END_DONE;
      itc_end_half <= 5'd0;
      itc_end_crc_fail <= 1'b0;
      itc_end_cycles <= 32'd0;
    end else begin
      itc_half_start <= itc_half_start && stall;
      itc_crc_start  <= 1'b0;
      if (itc_end_ready) begin
        itc_end_valid <= 1'b0;
      end
      if (itc_counting && !itc_release_wait) begin
        itc_cycles <= itc_cycles + 32'd1;
      end

      // verdict of a scanned half-iteration
      if (itc_pending && crc_done) begin
        if (pending_stop) begin
          itc_pending <= 1'b0;
          itc_counting <= 1'b0;
          itc_end_valid <= 1'b1;
          itc_end_kind <= END_DONE;
          itc_end_half <= itc_pending_half;
          itc_end_crc_fail <= !crc_pass;
          itc_end_cycles <= itc_cycles;
          if (itc_state == STATE_FINAL || itc_state == STATE_START) begin
            itc_state <= STATE_IDLE;
          end else begin
            itc_state <= STATE_DRAIN;
          end
        end else begin
          itc_pending <= 1'b0;
        end
      end else begin
        case (itc_state)
          STATE_IDLE: begin
            if (itc_job_start) begin
              itc_half   <= 5'd1;
              itc_cycles <= 32'd0;
              itc_state  <= STATE_START;
            end
          end

          STATE_START: begin
            if (job_abort && !itc_pending) begin
              if (end_free) begin
                itc_counting <= 1'b0;
                itc_end_valid <= 1'b1;
                itc_end_kind <= END_ABORT;
                itc_end_half <= 5'd0;
                itc_end_crc_fail <= 1'b0;
                itc_end_cycles <= itc_cycles;
                itc_state <= STATE_IDLE;
              end
            end else if (!half_hold && !job_abort) begin
              itc_half_start <= 1'b1;
              itc_counting <= 1'b1;
              itc_state <= STATE_RUN;
            end
          end

          STATE_RUN: begin
            if (barrier && !itc_pending && end_free) begin
              if (job_abort) begin
                itc_counting <= 1'b0;
                itc_end_valid <= 1'b1;
                itc_end_kind <= END_ABORT;
                itc_end_half <= 5'd0;
                itc_end_crc_fail <= 1'b0;
                itc_end_cycles <= itc_cycles;
                itc_state <= STATE_IDLE;
              end else if (pair_bad) begin
                itc_counting <= 1'b0;
                itc_end_valid <= 1'b1;
                itc_end_kind <= END_TABLE;
                itc_end_half <= 5'd0;
                itc_end_crc_fail <= 1'b0;
                itc_end_cycles <= itc_cycles;
                itc_state <= STATE_IDLE;
              end else if (pair_known && crc_on && !crc_busy) begin
                itc_pending <= 1'b1;
                itc_pending_half <= itc_half;
                itc_pending_stable <= half_stable;
                itc_crc_start <= 1'b1;
                itc_crc_half <= itc_half;
                if (last_half) begin
                  itc_state <= STATE_FINAL;
                end else begin
                  itc_half  <= itc_half + 5'd1;
                  itc_state <= STATE_START;
                end
              end else if (pair_known && !crc_on) begin
                if (stable_pass || last_half) begin
                  itc_counting <= 1'b0;
                  itc_end_valid <= 1'b1;
                  itc_end_kind <= END_DONE;
                  itc_end_half <= itc_half;
                  itc_end_crc_fail <= 1'b0;
                  itc_end_cycles <= itc_cycles;
                  itc_state <= STATE_IDLE;
                end else begin
                  itc_half  <= itc_half + 5'd1;
                  itc_state <= STATE_START;
                end
              end
            end
          end

          STATE_DRAIN: begin
            if (barrier) begin
              itc_state <= STATE_IDLE;
            end
          end

          default: begin
            itc_state <= itc_state;
          end
        endcase
      end
    end
  end

  tf_itc_crc u_crc (
      .clk       (clk),
      .rst_n     (rst_n),
      .crc_start (itc_crc_start),
      .crc_k     (job_k),
      .crc_poly  (job_crc_poly),
      .crc_length(crc_length_clamped),
      .crc_init  (job_crc_init),
      .crc_read  (itc_crc_read),
      .crc_chunk (itc_crc_chunk),
      .crc_data  (crc_data),
      .crc_busy  (crc_busy),
      .crc_done  (crc_done),
      .crc_pass  (crc_pass)
  );

endmodule
