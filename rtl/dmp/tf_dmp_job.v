// Demap job unit. A job reads its E / 2b symbols through DMA client 8 in
// chunks of at most 1,024, with the read requests issued ahead, and streams
// each chunk through the shared demapper as one grant. The LLR bytes are
// packed into 32-byte beats and written with one request per chunk, which we
// issue just before the chunk is fed so that every accepted write gets all of
// its data. After an error or an abort no new reads are issued, later chunks
// are drained unfed and the remaining beats go out without strobes.
module tf_dmp_job #(
    parameter JOB_WIDTH = 744
) (
    input clk,
    input rst_n,

    // job from tf_sch
    input                  job_valid,
    output                 job_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  [JOB_WIDTH-1:0] job_word,
    /* verilator lint_on UNUSEDSIGNAL */
    output                 unit_busy,

    // demapper through tf_dmp_arb
    output         job_in_valid,
    input          job_in_ready,
    output [255:0] job_in_symbols,
    output [  2:0] job_in_count,
    output [  2:0] job_in_modulation,
    output [  1:0] job_in_correction,
    output         job_in_last,
    input          job_out_valid,
    output         job_out_ready,
    input  [319:0] job_out_llr,
    input  [  5:0] job_out_count,
    // the byte count of the job decides where it ends
    /* verilator lint_off UNUSEDSIGNAL */
    input          job_out_last,
    /* verilator lint_on UNUSEDSIGNAL */

    // DMA client read port
    output         dmp_rd_req_valid,
    input          dma_rd_req_ready,
    output [  2:0] dmp_rd_req_queue,
    output         dmp_rd_req_region,
    output [ 39:0] dmp_rd_req_addr,
    output [ 11:0] dmp_rd_req_beats,
    input          dma_rd_valid,
    output         dmp_rd_ready,
    input  [255:0] dma_rd_data,
    input          dma_rd_last,
    input  [  1:0] dma_rd_status,

    // DMA client write port
    output         dmp_wr_req_valid,
    input          dma_wr_req_ready,
    output [  2:0] dmp_wr_req_queue,
    output         dmp_wr_req_region,
    output [ 39:0] dmp_wr_req_addr,
    output [ 11:0] dmp_wr_req_beats,
    output         dmp_wr_valid,
    input          dma_wr_ready,
    output [255:0] dmp_wr_data,
    output [ 31:0] dmp_wr_strb,
    output         dmp_wr_last,
    input          dma_wr_resp_valid,
    output         dmp_wr_resp_ready,
    input  [  1:0] dma_wr_resp_status,

    // end report
    output        end_valid,
    input         end_ready,
    output [ 6:0] end_handle,
    output [ 3:0] end_status,
    output [ 4:0] end_half_iterations,
    output [31:0] end_cycles,

    input [7:0] qm_abort_mask
);

  `include "tf_defs.vh"

  // the beat FIFO's count is not needed
  /* verilator lint_off PINCONNECTEMPTY */

  localparam DESC0 = TF_JOB_DESC_LSB;
  localparam E_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_E;
  localparam IN_LO_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_IN_LO;
  localparam IN_HI_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_IN_HI;
  localparam OUT_LO_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_OUT_LO;
  localparam OUT_HI_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_OUT_HI;
  localparam CORR_LSB = TF_JOB_SET_LSB + TF_SET_CORR_LSB;

  localparam BEAT_ADDR_WIDTH = TF_AXI_ADDR_WIDTH - 5;
  localparam SYMBOL_WIDTH = TF_E_WIDTH - 1;
  localparam CHUNK_WIDTH = 10;
  localparam CHUNK_SYMBOLS_WIDTH = 11;
  localparam PACK_BYTES = 96;
  localparam PACK_WIDTH = 8 * PACK_BYTES;
  localparam FILL_WIDTH = 7;
  localparam [FILL_WIDTH-1:0] BEAT_BYTES = 7'd32;
  localparam [FILL_WIDTH-1:0] FILL_READY_MAX = 7'd56;
  localparam [TF_DMA_LEN_WIDTH-1:0] CHUNK_IN_BEATS = 12'd256;

  // E / 2b is exact, so we get E / 6 and E / 10 as E / 2 times the inverse
  // of 3 or 5 modulo 2^19.
  localparam [SYMBOL_WIDTH-1:0] INVERSE_ONE = 19'd1;
  localparam [SYMBOL_WIDTH-1:0] INVERSE_THREE = 19'h2AAAB;
  localparam [SYMBOL_WIDTH-1:0] INVERSE_FIVE = 19'h4CCCD;

  // feeder states
  localparam [1:0] FEED_START = 2'd0;
  localparam [1:0] FEED_REQUEST = 2'd1;
  localparam [1:0] FEED_SEND = 2'd2;
  localparam [1:0] FEED_DRAIN = 2'd3;

  // Job registers
  reg                            job_active;
  reg  [                    2:0] job_setup;
  reg                            job_ending;
  reg  [TF_JOB_HANDLE_WIDTH-1:0] job_handle;
  reg  [    TF_D0_MOD_WIDTH-1:0] job_modulation;
  reg  [      TF_CORR_WIDTH-1:0] job_correction;
  reg  [       SYMBOL_WIDTH-1:0] job_half;
  reg  [       SYMBOL_WIDTH-1:0] job_inverse;
  reg  [       SYMBOL_WIDTH-1:0] job_symbols;
  reg  [        CHUNK_WIDTH-1:0] job_chunks;
  reg  [        CHUNK_WIDTH-1:0] job_last_chunk;
  reg  [   TF_DMA_LEN_WIDTH-1:0] job_last_in_beats;
  reg  [                    2:0] job_last_count;
  reg  [   TF_DMA_LEN_WIDTH-1:0] job_chunk_out_beats;
  reg  [   TF_DMA_LEN_WIDTH-1:0] job_last_out_beats;
  reg  [                   31:0] job_cycles;
  reg                            job_stop;
  reg                            job_aborted;
  reg  [    TF_STATUS_WIDTH-1:0] job_error;

  wire [     TF_QUEUE_WIDTH-1:0] job_queue = job_handle[TF_HANDLE_QUEUE_LSB+:TF_QUEUE_WIDTH];
  wire                           job_take = job_valid && job_ready;
  wire                           job_ready_state = (job_setup == 3'd0) && job_active;
  wire                           job_abort_seen = qm_abort_mask[job_queue];
  wire                           stop_abort = job_ready_state && job_abort_seen && !job_ending;

  assign job_ready = !job_active;
  assign unit_busy = job_active;

  // Setup
  wire [TF_E_WIDTH-1:0] take_e = job_word[E_LSB+:TF_E_WIDTH];
  wire [TF_D0_MOD_WIDTH-1:0] take_modulation = job_word[DESC0+TF_D0_MOD_LSB+:TF_D0_MOD_WIDTH];
  wire [SYMBOL_WIDTH-1:0] take_half = take_e[TF_E_WIDTH-1:1];
  wire [SYMBOL_WIDTH-1:0] setup_product = job_half * job_inverse;
  wire [CHUNK_SYMBOLS_WIDTH-1:0] setup_last_symbols =
      (job_symbols[CHUNK_WIDTH-1:0] == {CHUNK_WIDTH{1'b0}}) ? 11'd1024 :
      {1'b0, job_symbols[CHUNK_WIDTH-1:0]};
  wire [3:0] setup_bits = {1'b0, job_modulation} + 4'd1;
  // bytes of the last chunk, at most 10,240
  wire [13:0] setup_last_bytes = setup_last_symbols * {setup_bits, 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active <= 1'b0;
      job_setup <= 3'd0;
      job_handle <= {TF_JOB_HANDLE_WIDTH{1'b0}};
      job_modulation <= {TF_D0_MOD_WIDTH{1'b0}};
      job_correction <= {TF_CORR_WIDTH{1'b0}};
      job_half <= {SYMBOL_WIDTH{1'b0}};
      job_inverse <= INVERSE_ONE;
      job_symbols <= {SYMBOL_WIDTH{1'b0}};
      job_chunks <= {CHUNK_WIDTH{1'b0}};
      job_last_chunk <= {CHUNK_WIDTH{1'b0}};
      job_last_in_beats <= {TF_DMA_LEN_WIDTH{1'b0}};
      job_last_count <= 3'd0;
      job_chunk_out_beats <= {TF_DMA_LEN_WIDTH{1'b0}};
      job_last_out_beats <= {TF_DMA_LEN_WIDTH{1'b0}};
    end else begin
      if (job_take) begin
        job_active <= 1'b1;
        job_setup <= 3'b001;
        job_handle <= job_word[TF_JOB_HANDLE_LSB+:TF_JOB_HANDLE_WIDTH];
        job_modulation <= take_modulation;
        job_correction <= job_word[CORR_LSB+:TF_CORR_WIDTH];
        case (take_modulation)
          3'd1: begin
            job_half <= {1'b0, take_half[SYMBOL_WIDTH-1:1]};
            job_inverse <= INVERSE_ONE;
          end
          3'd2: begin
            job_half <= take_half;
            job_inverse <= INVERSE_THREE;
          end
          3'd3: begin
            job_half <= {2'b00, take_half[SYMBOL_WIDTH-1:2]};
            job_inverse <= INVERSE_ONE;
          end
          3'd4: begin
            job_half <= take_half;
            job_inverse <= INVERSE_FIVE;
          end
          default: begin
            job_half <= take_half;
            job_inverse <= INVERSE_ONE;
          end
        endcase
      end else if (end_valid && end_ready) begin
        job_active <= 1'b0;
      end

      // symbols, chunk counts, last lengths
      if (!job_take) begin
        job_setup <= {job_setup[1:0], 1'b0};
      end
      if (job_setup[0]) begin
        job_symbols <= setup_product;
      end
      if (job_setup[1]) begin
        job_chunks <= {1'b0, job_symbols[SYMBOL_WIDTH-1:CHUNK_WIDTH]} +
            {{(CHUNK_WIDTH - 1) {1'b0}}, |job_symbols[CHUNK_WIDTH-1:0]};
        job_last_chunk <= {1'b0, job_symbols[SYMBOL_WIDTH-1:CHUNK_WIDTH]} -
            {{(CHUNK_WIDTH - 1) {1'b0}}, ~|job_symbols[CHUNK_WIDTH-1:0]};
        job_last_in_beats <= {3'd0, setup_last_symbols[CHUNK_SYMBOLS_WIDTH-1:2]} +
            {11'd0, |setup_last_symbols[1:0]};
        job_last_count <= (setup_last_symbols[1:0] == 2'd0) ? 3'd4 : {1'b0, setup_last_symbols[1:0]};
        job_chunk_out_beats <= {2'd0, setup_bits, 6'd0};
      end
      if (job_setup[2]) begin
        job_last_out_beats <= {3'd0, setup_last_bytes[13:5]} + {11'd0, |setup_last_bytes[4:0]};
      end
    end
  end

  // Read requests, one per chunk
  reg rd_pending;
  reg [CHUNK_WIDTH:0] rd_issued;
  reg [BEAT_ADDR_WIDTH-1:0] rd_addr;
  reg [TF_DMA_LEN_WIDTH-1:0] rd_beats;
  wire rd_more = (rd_issued < {1'b0, job_chunks});
  wire rd_issue = job_ready_state && !job_ending && !rd_pending && rd_more && !job_stop &&
      !job_abort_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pending <= 1'b0;
      rd_issued <= {(CHUNK_WIDTH + 1) {1'b0}};
      rd_addr <= {BEAT_ADDR_WIDTH{1'b0}};
      rd_beats <= {TF_DMA_LEN_WIDTH{1'b0}};
    end else begin
      if (job_take) begin
        rd_issued <= {(CHUNK_WIDTH + 1) {1'b0}};
        rd_addr   <= {job_word[IN_HI_LSB+:8], job_word[IN_LO_LSB+5+:27]};
      end else if (rd_issue) begin
        rd_pending <= 1'b1;
        rd_beats <= (rd_issued[CHUNK_WIDTH-1:0] == job_last_chunk) ? job_last_in_beats : CHUNK_IN_BEATS;
      end else if (dmp_rd_req_valid && dma_rd_req_ready) begin
        rd_pending <= 1'b0;
        rd_issued <= rd_issued + 1'b1;
        rd_addr <= rd_addr + {{(BEAT_ADDR_WIDTH - TF_DMA_LEN_WIDTH) {1'b0}}, CHUNK_IN_BEATS};
      end
    end
  end

  assign dmp_rd_req_valid  = rd_pending;
  assign dmp_rd_req_queue  = job_queue;
  assign dmp_rd_req_region = TF_DMA_REGION_WINDOW;
  assign dmp_rd_req_addr   = {rd_addr, 5'd0};
  assign dmp_rd_req_beats  = rd_beats;

  // Feeder. A chunk whose first beat is refused, or that starts after the
  // stop, is drained without a write request.
  reg [1:0] feed_state;
  reg [CHUNK_WIDTH:0] feed_chunk;
  reg [CHUNK_WIDTH:0] feed_answered;
  reg [BEAT_ADDR_WIDTH-1:0] feed_wr_addr;
  reg [TF_DMA_LEN_WIDTH-1:0] feed_wr_beats;

  wire feed_last_chunk = (feed_chunk[CHUNK_WIDTH-1:0] == job_last_chunk);
  wire feed_beat_take = dma_rd_valid && dmp_rd_ready;
  wire feed_refused = dma_rd_valid && (dma_rd_status == TF_DMA_STATUS_REGION);
  wire feed_bus = feed_beat_take && (dma_rd_status == TF_DMA_STATUS_BUS);
  wire feed_wr_take = dmp_wr_req_valid && dma_wr_req_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_state <= FEED_START;
      feed_chunk <= {(CHUNK_WIDTH + 1) {1'b0}};
      feed_answered <= {(CHUNK_WIDTH + 1) {1'b0}};
      feed_wr_addr <= {BEAT_ADDR_WIDTH{1'b0}};
      feed_wr_beats <= {TF_DMA_LEN_WIDTH{1'b0}};
    end else if (job_take) begin
      feed_state <= FEED_START;
      feed_chunk <= {(CHUNK_WIDTH + 1) {1'b0}};
      feed_answered <= {(CHUNK_WIDTH + 1) {1'b0}};
      feed_wr_addr <= {job_word[OUT_HI_LSB+:8], job_word[OUT_LO_LSB+5+:27]};
    end else begin
      case (feed_state)
        FEED_START: begin
          if (dma_rd_valid && job_active) begin
            if (job_stop || stop_abort || feed_refused) begin
              feed_state <= FEED_DRAIN;
            end else begin
              feed_state <= FEED_REQUEST;
              feed_wr_beats <= feed_last_chunk ? job_last_out_beats : job_chunk_out_beats;
            end
          end
        end
        FEED_REQUEST: begin
          if (feed_wr_take) begin
            feed_state <= FEED_SEND;
            feed_wr_addr <= feed_wr_addr +
                {{(BEAT_ADDR_WIDTH - TF_DMA_LEN_WIDTH) {1'b0}}, job_chunk_out_beats};
          end
        end
        default: begin
          if (feed_beat_take && dma_rd_last) begin
            feed_state <= FEED_START;
            feed_answered <= feed_answered + 1'b1;
            if (feed_state == FEED_SEND) begin
              feed_chunk <= feed_chunk + 1'b1;
            end
          end
        end
      endcase
    end
  end

  assign dmp_rd_ready = (feed_state == FEED_DRAIN) || ((feed_state == FEED_SEND) && job_in_ready);

  assign job_in_valid = (feed_state == FEED_SEND) && dma_rd_valid;
  assign job_in_symbols = dma_rd_data;
  assign job_in_count = (feed_last_chunk && dma_rd_last) ? job_last_count : 3'd4;
  assign job_in_modulation = job_modulation;
  assign job_in_correction = job_correction;
  assign job_in_last = dma_rd_last;

  assign dmp_wr_req_valid = (feed_state == FEED_REQUEST);
  assign dmp_wr_req_queue = job_queue;
  assign dmp_wr_req_region = TF_DMA_REGION_WINDOW;
  assign dmp_wr_req_addr = {feed_wr_addr, 5'd0};
  assign dmp_wr_req_beats = feed_wr_beats;

  // Packer. Bytes above the fill level are kept at zero, so we OR a new group
  // in at the fill level left after this cycle's beat.
  reg [PACK_WIDTH-1:0] pack_data;
  reg [FILL_WIDTH-1:0] pack_fill;
  reg [TF_E_WIDTH-1:0] pack_left;

  wire beat_room;
  wire beat_pending;
  reg [TF_DMA_LEN_WIDTH-1:0] beat_left;
  reg [CHUNK_WIDTH:0] beat_chunk;
  reg beat_first;

  wire pack_full_beat = (pack_fill >= BEAT_BYTES);
  wire pack_flush = (pack_fill != {FILL_WIDTH{1'b0}}) && (pack_left == {TF_E_WIDTH{1'b0}});
  wire pack_emit = (pack_full_beat || pack_flush) && beat_room;
  wire [FILL_WIDTH-1:0] pack_base = !pack_emit ? pack_fill :
      pack_full_beat ? pack_fill - BEAT_BYTES : {FILL_WIDTH{1'b0}};
  wire pack_take = job_out_valid && job_out_ready;

  reg [319:0] pack_mask;
  integer mask_byte;

  always @(*) begin
    for (mask_byte = 0; mask_byte < 40; mask_byte = mask_byte + 1) begin
      pack_mask[8*mask_byte+:8] = (mask_byte < job_out_count) ? 8'hff : 8'h00;
    end
  end

  wire [PACK_WIDTH-1:0] pack_group = {{(PACK_WIDTH - 320) {1'b0}}, job_out_llr & pack_mask} <<
      {pack_base, 3'b000};
  wire [PACK_WIDTH-1:0] pack_kept = pack_emit ? {256'd0, pack_data[PACK_WIDTH-1:256]} : pack_data;

  assign job_out_ready = (pack_fill <= FILL_READY_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_data <= {PACK_WIDTH{1'b0}};
      pack_fill <= {FILL_WIDTH{1'b0}};
      pack_left <= {TF_E_WIDTH{1'b0}};
    end else if (job_take) begin
      pack_data <= {PACK_WIDTH{1'b0}};
      pack_fill <= {FILL_WIDTH{1'b0}};
      pack_left <= take_e;
    end else begin
      pack_data <= pack_kept | (pack_take ? pack_group : {PACK_WIDTH{1'b0}});
      pack_fill <= pack_base + (pack_take ? {1'b0, job_out_count} : {FILL_WIDTH{1'b0}});
      if (pack_take) begin
        pack_left <= pack_left - {{(TF_E_WIDTH - 6) {1'b0}}, job_out_count};
      end
    end
  end

  // Output beats. Only the final beat of the job can be partial, because
  // every write request but the last is a whole number of beats. The
  // two-entry FIFO keeps dma_wr_ready off the packer's timing path.
  reg [31:0] pack_strb;
  integer strb_byte;

  always @(*) begin
    for (strb_byte = 0; strb_byte < 32; strb_byte = strb_byte + 1) begin
      pack_strb[strb_byte] = !job_stop && (pack_full_beat || (strb_byte < pack_fill));
    end
  end

  wire [TF_DMA_LEN_WIDTH-1:0] beat_request_beats =
      (beat_chunk[CHUNK_WIDTH-1:0] == job_last_chunk) ? job_last_out_beats : job_chunk_out_beats;
  wire [TF_DMA_LEN_WIDTH-1:0] beat_remaining = beat_first ? beat_request_beats : beat_left;
  wire beat_done = dmp_wr_valid && dma_wr_ready && dmp_wr_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_left  <= {TF_DMA_LEN_WIDTH{1'b0}};
      beat_chunk <= {(CHUNK_WIDTH + 1) {1'b0}};
      beat_first <= 1'b1;
    end else if (job_take) begin
      beat_chunk <= {(CHUNK_WIDTH + 1) {1'b0}};
      beat_first <= 1'b1;
    end else if (pack_emit) begin
      beat_left  <= beat_remaining - 12'd1;
      beat_first <= (beat_remaining == 12'd1);
      if (beat_remaining == 12'd1) begin
        beat_chunk <= beat_chunk + 1'b1;
      end
    end
  end

  tf_fifo #(
      .WIDTH(256 + 32 + 1),
      .DEPTH(2)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (pack_emit),
      .in_ready (beat_room),
      .in_data  ({beat_remaining == 12'd1, pack_strb, pack_data[255:0]}),
      .out_valid(beat_pending),
      .out_ready(dma_wr_ready),
      .out_data ({dmp_wr_last, dmp_wr_strb, dmp_wr_data}),
      .count    ()
  );

  assign dmp_wr_valid = beat_pending;

  // Write responses
  reg [CHUNK_WIDTH:0] resp_count;
  reg [CHUNK_WIDTH:0] written_count;

  assign dmp_wr_resp_ready = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_count <= {(CHUNK_WIDTH + 1) {1'b0}};
      written_count <= {(CHUNK_WIDTH + 1) {1'b0}};
    end else if (job_take) begin
      resp_count <= {(CHUNK_WIDTH + 1) {1'b0}};
      written_count <= {(CHUNK_WIDTH + 1) {1'b0}};
    end else begin
      if (dma_wr_resp_valid) begin
        resp_count <= resp_count + 1'b1;
      end
      if (beat_done) begin
        written_count <= written_count + 1'b1;
      end
    end
  end

  // Stop and status. The first error decides the status. An abort counts
  // until the end is offered, also when every read has been requested,
  // because the chunks still to come would otherwise be fed and written.
  wire stop_window = ((feed_state == FEED_START) && feed_refused && job_active) ||
      (dma_wr_resp_valid && dma_wr_resp_status == TF_DMA_STATUS_REGION);
  wire stop_bus = ((feed_state != FEED_DRAIN) && feed_bus) ||
      (dma_wr_resp_valid && dma_wr_resp_status == TF_DMA_STATUS_BUS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_stop <= 1'b0;
      job_aborted <= 1'b0;
      job_error <= TF_STATUS_OK;
    end else if (job_take) begin
      job_stop <= 1'b0;
      job_aborted <= 1'b0;
      job_error <= TF_STATUS_OK;
    end else if (!job_stop) begin
      if (stop_window) begin
        job_stop  <= 1'b1;
        job_error <= TF_STATUS_WINDOW;
      end else if (stop_bus) begin
        job_stop  <= 1'b1;
        job_error <= TF_STATUS_BUS;
      end else if (stop_abort) begin
        job_stop <= 1'b1;
        job_aborted <= 1'b1;
      end
    end
  end

  // End report
  wire job_drained = job_ready_state && !rd_pending && (!rd_more || job_stop) &&
      (feed_answered == rd_issued) && (feed_state == FEED_START) &&
      (written_count == feed_chunk) && (resp_count == feed_chunk) && !beat_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_ending <= 1'b0;
      job_cycles <= 32'd0;
    end else if (job_take) begin
      job_ending <= 1'b0;
      job_cycles <= 32'd1;
    end else begin
      if (job_drained && !job_ending) begin
        job_ending <= 1'b1;
      end else if (end_valid && end_ready) begin
        job_ending <= 1'b0;
      end
      if (job_active && !job_ending && job_cycles != 32'hffff_ffff) begin
        job_cycles <= job_cycles + 32'd1;
      end
    end
  end

  wire job_ok = (job_error == TF_STATUS_OK) && !job_aborted;

  assign end_valid = job_ending;
  assign end_handle = job_handle;
  assign end_status = (job_error != TF_STATUS_OK) ? job_error :
      job_aborted ? TF_STATUS_ABORTED : TF_STATUS_OK;
  assign end_half_iterations = {TF_HALF_ITER_WIDTH{1'b0}};
  assign end_cycles = job_ok ? job_cycles : 32'd0;

endmodule
