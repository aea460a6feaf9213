// Output unit. Ended jobs are taken from the engines' res ports one at a
// time in round robin. A job with results writes its hard decisions as one
// request and, when asked, its LLR export as one short request per sub-block
// and 32-step window, placed at its natural offset with byte strobes. The end
// goes to tf_qm once every write has its response.
module tf_out #(
    parameter ENGINES   = 4,
    parameter JOB_WIDTH = 744
) (
    input clk,
    input rst_n,

    // engine results, engine e in slice e
    input  [          ENGINES-1:0] res_valid,
    output [          ENGINES-1:0] res_ready,
    input  [ENGINES*JOB_WIDTH-1:0] res_job,
    input  [        ENGINES*4-1:0] res_status,
    input  [        ENGINES*5-1:0] res_half_iterations,
    input  [       ENGINES*32-1:0] res_cycles,
    output [                  7:0] res_hard_addr,
    input  [       ENGINES*64-1:0] res_hard_data,
    output [                 10:0] res_llr_addr,
    input  [       ENGINES*64-1:0] res_llr_data,
    output [          ENGINES-1:0] res_release,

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

    input [7:0] qm_abort_mask
);

  `include "tf_defs.vh"

  // job word fields
  localparam DESC0 = TF_JOB_DESC_LSB;
  localparam K_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_K;
  localparam OUT_LO_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_OUT_LO;
  localparam OUT_HI_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_OUT_HI;
  localparam LLR_LO_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_LLR_LO;
  localparam LLR_HI_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_LLR_HI;
  localparam BEAT_WIDTH = TF_AXI_DATA_WIDTH + TF_AXI_STRB_WIDTH + 1;
  localparam FIFO_DEPTH = 4;
  localparam COUNT_WIDTH = 3;
  localparam OUTSTANDING_WIDTH = 10;

  // sequencer states
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_SETUP = 3'd1;
  localparam [2:0] STATE_REQUEST = 3'd2;
  localparam [2:0] STATE_HARD = 3'd3;
  localparam [2:0] STATE_LLR_READ = 3'd4;
  localparam [2:0] STATE_LLR_BEATS = 3'd5;
  localparam [2:0] STATE_WAIT = 3'd6;
  localparam [2:0] STATE_END = 3'd7;

  integer                       engine_index;

  reg     [                2:0] out_state;

  // job taken from an engine
  reg     [                1:0] out_engine;
  reg     [                1:0] out_last_engine;
  reg     [                6:0] out_handle;
  reg     [TF_STATUS_WIDTH-1:0] out_status;
  reg     [                4:0] out_half;
  reg     [               31:0] out_cycles;
  reg     [               10:0] out_bytes;
  reg     [               39:0] out_hard_base;
  reg     [               39:0] out_llr_base;
  reg                           out_export;
  reg                           out_llr_phase;
  reg                           out_released;
  reg                           out_reads_done;
  reg                           out_aborted;
  reg     [                1:0] out_error;

  wire    [                2:0] out_queue = out_handle[6:4];
  wire                          out_abort = qm_abort_mask[out_queue];
  wire                          out_stop = (out_error != TF_DMA_STATUS_OK) || out_abort;

  // round robin over the engines after the last one served
  reg                           pick_valid;
  reg     [                1:0] pick_engine;
  reg     [                2:0] pick_step;
  reg     [                1:0] pick_candidate;

  always @(*) begin
    pick_valid  = 1'b0;
    pick_engine = 2'd0;
    for (pick_step = 3'd4; pick_step >= 3'd1; pick_step = pick_step - 3'd1) begin
      pick_candidate = out_last_engine + pick_step[1:0];
      if ({1'b0, pick_candidate} < ENGINES && res_valid[pick_candidate]) begin
        pick_valid  = 1'b1;
        pick_engine = pick_candidate;
      end
    end
  end

  // take the picked job
  wire take = (out_state == STATE_IDLE) && pick_valid;
  wire [JOB_WIDTH-1:0] take_job = res_job[JOB_WIDTH*pick_engine+:JOB_WIDTH];
  wire [3:0] take_status = res_status[4*pick_engine+:4];
  wire take_data = (take_status == TF_STATUS_OK) || (take_status == TF_STATUS_CRC_FAIL);

  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_res_ready
      assign res_ready[engine] = take && (pick_engine == engine);
    end
  endgenerate

  // hard decisions, K / 8 bytes with a strobed last beat
  wire [6:0] hard_beats = out_bytes[10:5] + {5'd0, out_bytes[4:0] != 5'd0};
  wire [4:0] hard_tail_bytes = out_bytes[4:0];
  reg [8:0] hard_read_index;
  reg [191:0] hard_lower;

  // LLR export, window w for steps 32w to 32w + 31
  wire [10:0] llr_steps = out_bytes;
  reg [10:0] llr_window_base;
  reg [13:0] llr_offset;
  reg [2:0] llr_sub_block;
  reg [5:0] llr_read_index;
  reg [5:0] llr_length;
  reg [255:0] llr_row[0:TF_MAP_UNITS-1];
  reg [511:0] llr_shifted;
  reg [63:0] llr_mask;
  reg [1:0] llr_beats;
  reg llr_beat_index;

  wire [10:0] llr_remaining = llr_steps - llr_window_base;
  wire [5:0] llr_window_length = (llr_remaining >= 11'd32) ? 6'd32 : llr_remaining[5:0];
  wire llr_last_window = (llr_remaining <= 11'd32);

  // read data one cycle after the address
  reg hard_read_s1;
  reg hard_last_s1;
  reg llr_read_s1;
  reg [4:0] llr_index_s1;

  // output beat FIFO
  wire fifo_in_valid;
  wire fifo_in_ready;
  wire [BEAT_WIDTH-1:0] fifo_in_data;
  wire fifo_out_valid;
  wire [BEAT_WIDTH-1:0] fifo_out_data;
  wire [COUNT_WIDTH-1:0] fifo_count;

  // beat FIFO input
  wire [63:0] hard_data = res_hard_data[64*out_engine+:64];
  wire [ 31:0] hard_tail_strobe = (hard_tail_bytes == 5'd0) ? 32'hffff_ffff :
      ~(32'hffff_ffff << hard_tail_bytes);
  wire [31:0] hard_strobe = hard_last_s1 ? hard_tail_strobe : 32'hffff_ffff;

  wire llr_push = (out_state == STATE_LLR_BEATS) && fifo_in_ready;
  wire llr_push_last = llr_beat_index || (llr_beats == 2'd1);

  assign fifo_in_valid = hard_read_s1 || llr_push;
  assign fifo_in_data = hard_read_s1 ? {hard_last_s1, hard_strobe, hard_data, hard_lower} :
      (llr_beat_index ? {1'b1, llr_mask[63:32], llr_shifted[511:256]} :
                        {llr_push_last, llr_mask[31:0], llr_shifted[255:0]});

  tf_fifo #(
      .WIDTH(BEAT_WIDTH),
      .DEPTH(FIFO_DEPTH)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(fifo_out_valid),
      .out_ready(dma_wr_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  // DMA write data
  assign out_wr_valid = fifo_out_valid;
  assign out_wr_data  = fifo_out_data[255:0];
  assign out_wr_strb  = fifo_out_data[287:256];
  assign out_wr_last  = fifo_out_data[288];

  // We issue a beat's first read only when the FIFO has room for the beat,
  // counting the one already in flight.
  wire hard_room = ({1'b0, fifo_count} + {3'd0, hard_read_s1}) < 4'd3;
  wire hard_read = (out_state == STATE_HARD) && (hard_room || hard_read_index[1:0] != 2'd0);
  wire hard_read_last = hard_read_index == {hard_beats - 7'd1, 2'd3};
  wire llr_read = (out_state == STATE_LLR_READ);
  wire llr_read_last = llr_read_index == llr_length - 6'd1;

  // result buffer addresses
  assign res_hard_addr = hard_read_index[7:0];
  assign res_llr_addr  = llr_window_base + {5'd0, llr_read_index};

  // requests and responses
  reg                          request_valid;
  reg  [                 39:0] request_addr;
  reg  [                  1:0] request_beats;
  reg  [OUTSTANDING_WIDTH-1:0] outstanding;

  wire                         request_take = request_valid && dma_wr_req_ready;
  wire                         response_take = dma_wr_resp_valid;

  assign out_wr_req_valid  = request_valid;
  assign out_wr_req_queue  = out_queue;
  assign out_wr_req_region = TF_DMA_REGION_WINDOW;
  assign out_wr_req_addr   = request_addr;
  assign out_wr_req_beats  = out_llr_phase ? {10'd0, request_beats} : {5'd0, hard_beats};
  assign out_wr_resp_ready = 1'b1;

  // release after the last read or a stop
  wire release_now = (out_state != STATE_IDLE) && (out_state != STATE_END) && !out_released &&
      out_reads_done && !hard_read_s1 && !llr_read_s1;

  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_release
      assign res_release[engine] = release_now && (out_engine == engine);
    end
  endgenerate

  // nothing left in flight
  wire drained = !request_valid && !fifo_out_valid && !hard_read_s1 && (outstanding == 0);

  // sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state <= STATE_IDLE;
      out_engine <= 2'd0;
      out_last_engine <= 2'd0;
      out_handle <= 7'd0;
      out_status <= TF_STATUS_OK;
      out_half <= 5'd0;
      out_cycles <= 32'd0;
      out_bytes <= 11'd0;
      out_hard_base <= 40'd0;
      out_llr_base <= 40'd0;
      out_export <= 1'b0;
      out_llr_phase <= 1'b0;
      out_released <= 1'b1;
      out_reads_done <= 1'b0;
      out_aborted <= 1'b0;
      out_error <= TF_DMA_STATUS_OK;
      hard_read_index <= 9'd0;
      llr_window_base <= 11'd0;
      llr_offset <= 14'd0;
      llr_sub_block <= 3'd0;
      llr_read_index <= 6'd0;
      llr_length <= 6'd0;
      llr_beats <= 2'd0;
      llr_beat_index <= 1'b0;
      request_valid <= 1'b0;
      request_addr <= 40'd0;
      request_beats <= 2'd0;
      outstanding <= {OUTSTANDING_WIDTH{1'b0}};
      hard_read_s1 <= 1'b0;
      hard_last_s1 <= 1'b0;
      llr_read_s1 <= 1'b0;
      llr_index_s1 <= 5'd0;
    end else begin
      hard_read_s1 <= hard_read && (hard_read_index[1:0] == 2'd3);
      hard_last_s1 <= hard_read && hard_read_last;
      llr_read_s1  <= llr_read;
      llr_index_s1 <= llr_read_index[4:0];

      if (release_now) begin
        out_released <= 1'b1;
      end

      outstanding <= outstanding + {{(OUTSTANDING_WIDTH - 1) {1'b0}}, request_take} -
          {{(OUTSTANDING_WIDTH - 1) {1'b0}}, response_take};
      if (response_take && dma_wr_resp_status != TF_DMA_STATUS_OK &&
          out_error == TF_DMA_STATUS_OK) begin
        out_error <= dma_wr_resp_status;
      end

      case (out_state)
        STATE_IDLE: begin
          if (take) begin
            out_engine <= pick_engine;
            out_last_engine <= pick_engine;
            out_handle <= take_job[TF_JOB_HANDLE_LSB+:TF_JOB_HANDLE_WIDTH];
            out_status <= take_status;
            out_half <= res_half_iterations[5*pick_engine+:5];
            out_cycles <= res_cycles[32*pick_engine+:32];
            out_bytes <= take_job[K_LSB+3+:11];
            out_hard_base <= {take_job[OUT_HI_LSB+:8], take_job[OUT_LO_LSB+5+:27], 5'd0};
            out_llr_base <= {take_job[LLR_HI_LSB+:8], take_job[LLR_LO_LSB+5+:27], 5'd0};
            out_export <= take_job[DESC0+TF_D0_EXPORT_BIT];
            out_llr_phase <= 1'b0;
            out_released <= !take_data;
            out_reads_done <= 1'b0;
            out_aborted <= 1'b0;
            out_error <= TF_DMA_STATUS_OK;
            hard_read_index <= 9'd0;
            llr_window_base <= 11'd0;
            llr_offset <= 14'd0;
            llr_sub_block <= 3'd0;
            out_state <= take_data ? STATE_SETUP : STATE_END;
          end
        end

        // next request, or stop on an error or abort
        STATE_SETUP: begin
          if (!llr_read_s1) begin
            if (out_stop) begin
              out_aborted <= (out_error == TF_DMA_STATUS_OK);
              out_reads_done <= 1'b1;
              out_state <= STATE_WAIT;
            end else begin
              request_valid <= 1'b1;
              if (out_llr_phase) begin
                request_addr <= out_llr_base + {26'd0, llr_offset[13:5], 5'd0};
                request_beats <= ({1'b0, llr_offset[4:0]} + llr_length > 6'd32) ? 2'd2 : 2'd1;
                llr_beats <= ({1'b0, llr_offset[4:0]} + llr_length > 6'd32) ? 2'd2 : 2'd1;
              end else begin
                request_addr <= out_hard_base;
              end
              out_state <= STATE_REQUEST;
            end
          end
        end

        STATE_REQUEST: begin
          if (request_take) begin
            request_valid <= 1'b0;
            llr_beat_index <= 1'b0;
            out_state <= out_llr_phase ? STATE_LLR_BEATS : STATE_HARD;
          end
        end

        STATE_HARD: begin
          if (hard_read) begin
            hard_read_index <= hard_read_index + 9'd1;
            if (hard_read_last) begin
              if (out_export) begin
                out_llr_phase <= 1'b1;
                llr_read_index <= 6'd0;
                llr_length <= llr_window_length;
                out_state <= STATE_LLR_READ;
              end else begin
                out_reads_done <= 1'b1;
                out_state <= STATE_WAIT;
              end
            end
          end
        end

        STATE_LLR_READ: begin
          llr_read_index <= llr_read_index + 6'd1;
          if (llr_read_last) begin
            llr_sub_block <= 3'd0;
            llr_offset <= {3'd0, llr_window_base};
            if (llr_last_window) begin
              out_reads_done <= 1'b1;
            end
            out_state <= STATE_SETUP;
          end
        end

        STATE_LLR_BEATS: begin
          if (llr_push) begin
            llr_beat_index <= 1'b1;
            if (llr_push_last) begin
              llr_sub_block <= llr_sub_block + 3'd1;
              llr_offset <= llr_offset + {3'd0, llr_steps};
              if (llr_sub_block != 3'd7) begin
                out_state <= STATE_SETUP;
              end else if (!llr_last_window) begin
                llr_window_base <= llr_window_base + 11'd32;
                llr_read_index <= 6'd0;
                llr_length <= (llr_remaining - 11'd32 >= 11'd32) ? 6'd32 :
                    llr_remaining[5:0] - 6'd32;
                out_state <= STATE_LLR_READ;
              end else begin
                out_state <= STATE_WAIT;
              end
            end
          end
        end

        STATE_WAIT: begin
          if (drained && out_released) begin
            out_state <= STATE_END;
          end
        end

        default: begin
          if (end_ready) begin
            out_state <= STATE_IDLE;
          end
        end
      endcase
    end
  end

  // A hard beat takes four 64-bit reads in consecutive cycles, and
  // hard_read_s1 marks only the last of them. In STATE_HARD a read index that
  // is not a multiple of four therefore means that the word of the previous
  // read arrives now.
  wire [1:0] hard_word_s1 = hard_read_index[1:0] - 2'd1;

  always @(posedge clk) begin
    if (out_state == STATE_HARD && hard_read_index[1:0] != 2'd0) begin
      hard_lower[64*hard_word_s1+:64] <= hard_data;
    end
  end

  // LLR rows and shifted beats, no reset
  wire [255:0] llr_selected_row = llr_row[llr_sub_block];

  always @(posedge clk) begin
    if (llr_read_s1) begin
      for (engine_index = 0; engine_index < TF_MAP_UNITS; engine_index = engine_index + 1) begin
        llr_row[engine_index][8*llr_index_s1+:8] <= res_llr_data[64*out_engine+8*engine_index+:8];
      end
    end
    if (out_state == STATE_SETUP) begin
      llr_shifted <= {256'd0, llr_selected_row} << {llr_offset[4:0], 3'd0};
      llr_mask <= {32'd0, ~(32'hffff_ffff << llr_length)} << llr_offset[4:0];
    end
  end

  // End report. A stop for an abort reports ABORTED. Otherwise a refused or
  // failed write decides the status, even when it is answered after the last
  // request.
  wire end_with_data = (out_status == TF_STATUS_OK) || (out_status == TF_STATUS_CRC_FAIL);
  wire end_error = (out_error != TF_DMA_STATUS_OK);
  wire end_clean = end_with_data && !out_aborted && !end_error;

  assign end_valid = (out_state == STATE_END);
  assign end_handle = out_handle;
  assign end_status = out_aborted ? TF_STATUS_ABORTED :
      !end_error ? out_status :
      (out_error == TF_DMA_STATUS_REGION) ? TF_STATUS_WINDOW : TF_STATUS_BUS;
  assign end_half_iterations = end_clean ? out_half : 5'd0;
  assign end_cycles = end_clean ? out_cycles : 32'd0;

endmodule
