// We take ended jobs from the engines in round robin and keep a record of
// each one until its last write response has come back. tf_out_read copies
// the results of a job into the row ring and releases the engine, while
// tf_out_write sends the hard decisions and LLRs of that job or the one
// before. Ends go to tf_qm in the order in which the jobs were taken.
module tf_out #(
    parameter ENGINES   = 4,
    parameter JOB_WIDTH = 744
) (
    input clk,
    input rst_n,

    // engine results, one slice each
    input  [          ENGINES-1:0] res_valid,
    output [          ENGINES-1:0] res_ready,
    input  [ENGINES*JOB_WIDTH-1:0] res_job,
    input  [        ENGINES*4-1:0] res_status,
    input  [        ENGINES*5-1:0] res_half_iterations,
    input  [       ENGINES*32-1:0] res_cycles,
    output [                  7:0] res_hard_addr,
    input  [       ENGINES*64-1:0] res_hard_data,
    output [                  9:0] res_llr_addr,
    input  [      ENGINES*128-1:0] res_llr_data,
    output [          ENGINES-1:0] res_release,
    input  [          ENGINES-1:0] res_release_wait,

    // DMA client write port
    output         out_wr_req_valid,
    input          dma_wr_req_ready,
    output [  2:0] out_wr_req_queue,
    output         out_wr_req_region,
    output [ 39:0] out_wr_req_addr,
    output [ 11:0] out_wr_req_beats,
    output         out_wr_valid,
    input          dma_wr_ready,
    output [255:0] out_wr_data,
    output [ 31:0] out_wr_strb,
    output         out_wr_last,
    input          dma_wr_resp_valid,
    output         out_wr_resp_ready,
    input  [  1:0] dma_wr_resp_status,

    // end report to tf_qm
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

  // job word fields
  localparam WORD0_LSB = TF_JOB_DESC_LSB;
  localparam K_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_K;
  localparam OUT_LO_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_OUT_LO;
  localparam OUT_HI_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_OUT_HI;
  localparam LLR_LO_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_LLR_LO;
  localparam LLR_HI_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_LLR_HI;
  localparam RING_ADDR_WIDTH = $clog2(TF_OUT_RING_ROWS);
  localparam LANES = 4;
  localparam LANE_WIDTH = 64;
  localparam OUTSTANDING_WIDTH = 7;
  localparam SLOTS = 2;

  genvar engine;
  genvar lane;

  // job records
  reg [SLOTS-1:0] job_valid;
  reg [SLOTS-1:0] job_data;
  reg [SLOTS-1:0] job_export;
  reg [SLOTS-1:0] job_issued;
  reg [SLOTS-1:0] job_released;
  reg [SLOTS-1:0] job_stopped;
  reg [SLOTS-1:0] job_aborted;
  reg [6:0] job_handle[0:SLOTS-1];
  reg [TF_STATUS_WIDTH-1:0] job_status[0:SLOTS-1];
  reg [4:0] job_half_iterations[0:SLOTS-1];
  reg [31:0] job_cycles[0:SLOTS-1];
  reg [10:0] job_bytes[0:SLOTS-1];
  reg [34:0] job_hard_base[0:SLOTS-1];
  reg [34:0] job_llr_base[0:SLOTS-1];
  reg [1:0] job_error[0:SLOTS-1];
  reg [OUTSTANDING_WIDTH-1:0] job_outstanding[0:SLOTS-1];

  // slot and engine pointers
  reg take_slot;
  reg end_slot;
  reg issue_slot;
  reg read_slot;
  reg [1:0] read_engine;
  reg [1:0] last_engine;

  // round robin from the last engine taken
  reg pick_valid;
  reg [1:0] pick_engine;
  reg [2:0] pick_step;
  reg [1:0] pick_candidate;

  always @(*) begin
    pick_valid  = 1'b0;
    pick_engine = 2'd0;
    for (pick_step = 3'd4; pick_step >= 3'd1; pick_step = pick_step - 3'd1) begin
      pick_candidate = last_engine + pick_step[1:0];
      if ({1'b0, pick_candidate} < ENGINES && res_valid[pick_candidate]) begin
        pick_valid  = 1'b1;
        pick_engine = pick_candidate;
      end
    end
  end

  // job take
  wire read_busy;
  wire take = pick_valid && !read_busy && !(&job_valid);
  wire [JOB_WIDTH-1:0] take_job = res_job[JOB_WIDTH*pick_engine+:JOB_WIDTH];
  wire [3:0] take_status = res_status[4*pick_engine+:4];
  wire take_data = (take_status == TF_STATUS_OK) || (take_status == TF_STATUS_CRC_FAIL);

  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_res_ready
      assign res_ready[engine] = take && (pick_engine == engine);
    end
  endgenerate

  // result reads
  wire read_release;
  wire read_hard_done;
  wire [2:0] read_tiles_done;
  wire [RING_ADDR_WIDTH:0] ring_free;
  wire ring_write_enable;
  wire [LANES*RING_ADDR_WIDTH-1:0] ring_write_address;
  wire [LANES*LANE_WIDTH-1:0] ring_write_data;
  wire ring_read_enable;
  wire [RING_ADDR_WIDTH-1:0] ring_read_address;
  wire [LANES*LANE_WIDTH-1:0] ring_read_data;

  tf_out_read #(
      .ENGINES        (ENGINES),
      .RING_ADDR_WIDTH(RING_ADDR_WIDTH)
  ) u_read (
      .clk               (clk),
      .rst_n             (rst_n),
      .read_start        (take && take_data),
      .read_engine       (pick_engine),
      .read_bytes        (take_job[K_LSB+3+:11]),
      .read_export       (take_job[WORD0_LSB+TF_D0_EXPORT_BIT]),
      .read_busy         (read_busy),
      .read_release      (read_release),
      .read_hard_done    (read_hard_done),
      .read_tiles_done   (read_tiles_done),
      .res_hard_addr     (res_hard_addr),
      .res_hard_data     (res_hard_data),
      .res_llr_addr      (res_llr_addr),
      .res_llr_data      (res_llr_data),
      .ring_free         (ring_free),
      .ring_write_enable (ring_write_enable),
      .ring_write_address(ring_write_address),
      .ring_write_data   (ring_write_data)
  );

  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_release
      assign res_release[engine] = read_release && (read_engine == engine);
    end
  endgenerate

  // We count the cycles in which the next job of an engine waits for the
  // release and charge them to the job that holds the engine. They are added
  // at the release, with the waiting cycle of the release itself.
  reg [31:0] wait_cycles[0:ENGINES-1];
  wire [31:0] release_wait_cycles = wait_cycles[read_engine] +
      {31'd0, res_release_wait[read_engine]};

  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_wait
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_cycles[engine] <= 32'd0;
        end else if (res_release[engine]) begin
          wait_cycles[engine] <= 32'd0;
        end else if (res_release_wait[engine]) begin
          wait_cycles[engine] <= wait_cycles[engine] + 32'd1;
        end
      end
    end
  endgenerate

  // row ring, one RAM per lane
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_ring
      tf_ram_1r1w #(
          .WIDTH     (LANE_WIDTH),
          .DEPTH     (TF_OUT_RING_ROWS),
          .ADDR_WIDTH(RING_ADDR_WIDTH)
      ) u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .write_enable (ring_write_enable),
          .write_address(ring_write_address[RING_ADDR_WIDTH*lane+:RING_ADDR_WIDTH]),
          .write_data   (ring_write_data[LANE_WIDTH*lane+:LANE_WIDTH]),
          .read_enable  (ring_read_enable),
          .read_address (ring_read_address),
          .read_data    (ring_read_data[LANE_WIDTH*lane+:LANE_WIDTH])
      );
    end
  endgenerate

  // request walk
  wire [2:0] issue_queue = job_handle[issue_slot][6:4];
  wire issue_stop = job_stopped[issue_slot] || (job_error[issue_slot] != TF_DMA_STATUS_OK) ||
      qm_abort_mask[issue_queue];
  wire job_skip;
  wire job_done;

  tf_out_write #(
      .RING_ADDR_WIDTH(RING_ADDR_WIDTH)
  ) u_write (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_valid        (job_valid[issue_slot] && !job_issued[issue_slot]),
      .job_data         (job_data[issue_slot]),
      .job_export       (job_export[issue_slot]),
      .job_bytes        (job_bytes[issue_slot]),
      .job_hard_base    (job_hard_base[issue_slot]),
      .job_llr_base     (job_llr_base[issue_slot]),
      .job_queue        (issue_queue),
      .job_stop         (issue_stop),
      .job_current      (read_busy && (read_slot == issue_slot)),
      .job_hard_done    (read_hard_done),
      .job_tiles_done   (read_tiles_done),
      .job_skip         (job_skip),
      .job_done         (job_done),
      .out_wr_req_valid (out_wr_req_valid),
      .dma_wr_req_ready (dma_wr_req_ready),
      .out_wr_req_queue (out_wr_req_queue),
      .out_wr_req_region(out_wr_req_region),
      .out_wr_req_addr  (out_wr_req_addr),
      .out_wr_req_beats (out_wr_req_beats),
      .out_wr_valid     (out_wr_valid),
      .dma_wr_ready     (dma_wr_ready),
      .out_wr_data      (out_wr_data),
      .out_wr_strb      (out_wr_strb),
      .out_wr_last      (out_wr_last),
      .ring_free        (ring_free),
      .ring_read_enable (ring_read_enable),
      .ring_read_address(ring_read_address),
      .ring_read_data   (ring_read_data)
  );

  // A response belongs to the oldest record while that record has requests
  // unanswered and to the other record otherwise. This relies on tf_dma
  // answering in request order.
  wire request_take = out_wr_req_valid && dma_wr_req_ready;
  wire response_take = dma_wr_resp_valid;
  wire response_slot = (job_outstanding[end_slot] != {OUTSTANDING_WIDTH{1'b0}}) ? end_slot :
      !end_slot;

  assign out_wr_resp_ready = 1'b1;

  // end of the oldest record
  assign end_valid = job_valid[end_slot] && job_issued[end_slot] && job_released[end_slot] &&
      (job_outstanding[end_slot] == {OUTSTANDING_WIDTH{1'b0}});
  wire end_take = end_valid && end_ready;

  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid <= {SLOTS{1'b0}};
      job_data <= {SLOTS{1'b0}};
      job_export <= {SLOTS{1'b0}};
      job_issued <= {SLOTS{1'b0}};
      job_released <= {SLOTS{1'b0}};
      job_stopped <= {SLOTS{1'b0}};
      job_aborted <= {SLOTS{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        job_handle[slot] <= 7'd0;
        job_status[slot] <= TF_STATUS_OK;
        job_half_iterations[slot] <= 5'd0;
        job_cycles[slot] <= 32'd0;
        job_bytes[slot] <= 11'd0;
        job_hard_base[slot] <= 35'd0;
        job_llr_base[slot] <= 35'd0;
        job_error[slot] <= TF_DMA_STATUS_OK;
        job_outstanding[slot] <= {OUTSTANDING_WIDTH{1'b0}};
      end

      take_slot <= 1'b0;
      end_slot <= 1'b0;
      issue_slot <= 1'b0;
      read_slot <= 1'b0;
      read_engine <= 2'd0;
      last_engine <= 2'd0;
    end else begin
      // take
      if (take) begin
        job_valid[take_slot] <= 1'b1;
        job_data[take_slot] <= take_data;
        job_export[take_slot] <= take_job[WORD0_LSB+TF_D0_EXPORT_BIT];
        job_issued[take_slot] <= 1'b0;
        job_released[take_slot] <= !take_data;
        job_stopped[take_slot] <= 1'b0;
        job_aborted[take_slot] <= 1'b0;
        job_handle[take_slot] <= take_job[TF_JOB_HANDLE_LSB+:TF_JOB_HANDLE_WIDTH];
        job_status[take_slot] <= take_status;
        job_half_iterations[take_slot] <= res_half_iterations[5*pick_engine+:5];
        job_cycles[take_slot] <= res_cycles[32*pick_engine+:32];
        job_bytes[take_slot] <= take_job[K_LSB+3+:11];
        job_hard_base[take_slot] <= {take_job[OUT_HI_LSB+:8], take_job[OUT_LO_LSB+5+:27]};
        job_llr_base[take_slot] <= {take_job[LLR_HI_LSB+:8], take_job[LLR_LO_LSB+5+:27]};
        job_error[take_slot] <= TF_DMA_STATUS_OK;
        take_slot <= !take_slot;
        last_engine <= pick_engine;
        if (take_data) begin
          read_slot   <= take_slot;
          read_engine <= pick_engine;
        end
      end

      // release
      if (read_release) begin
        job_released[read_slot] <= 1'b1;
        job_cycles[read_slot]   <= job_cycles[read_slot] + release_wait_cycles;
      end

      // request stop
      if (job_skip && !job_stopped[issue_slot]) begin
        job_stopped[issue_slot] <= 1'b1;
        job_aborted[issue_slot] <= (job_error[issue_slot] == TF_DMA_STATUS_OK);
      end

      // all requests issued
      if (job_done) begin
        job_issued[issue_slot] <= 1'b1;
        issue_slot <= !issue_slot;
      end

      // outstanding writes
      if (request_take && !(response_take && response_slot == issue_slot)) begin
        job_outstanding[issue_slot] <= job_outstanding[issue_slot] + 1'b1;
      end

      if (response_take && !(request_take && response_slot == issue_slot)) begin
        job_outstanding[response_slot] <= job_outstanding[response_slot] - 1'b1;
      end

      // first write error
      if (response_take && dma_wr_resp_status != TF_DMA_STATUS_OK &&
          job_error[response_slot] == TF_DMA_STATUS_OK) begin
        job_error[response_slot] <= dma_wr_resp_status;
      end

      // end taken
      if (end_take) begin
        job_valid[end_slot] <= 1'b0;
        end_slot <= !end_slot;
      end
    end
  end

  // End report. A write error decides the status even when its response
  // comes after the last request, unless the job was stopped for an abort.
  wire end_with_data = (job_status[end_slot] == TF_STATUS_OK) ||
      (job_status[end_slot] == TF_STATUS_CRC_FAIL);
  wire end_error = (job_error[end_slot] != TF_DMA_STATUS_OK);
  wire end_aborted = job_aborted[end_slot];
  wire end_clean = end_with_data && !end_aborted && !end_error;

  assign end_handle = job_handle[end_slot];
  assign end_status = end_aborted ? TF_STATUS_ABORTED :
      !end_error ? job_status[end_slot] :
      (job_error[end_slot] == TF_DMA_STATUS_REGION) ? TF_STATUS_WINDOW : TF_STATUS_BUS;
  assign end_half_iterations = end_clean ? job_half_iterations[end_slot] : 5'd0;
  assign end_cycles = end_clean ? job_cycles[end_slot] : 32'd0;
  assign end_used_cycles = job_cycles[end_slot];

endmodule
