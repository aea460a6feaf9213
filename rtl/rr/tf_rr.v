// Rate recovery and HARQ combining of the load path. A load command fills
// one of two soft buffers from the circular-buffer or natural-order input
// (after the HARQ input when combining), writes the HARQ output, and hands
// the buffer to the drain, which feeds the engine slot while the next job
// fills the other buffer. A job that fails, is aborted or is cancelled is
// quiesced first: reads are drained, open HARQ writes are completed with
// zero-strobe beats, and every write response is collected.
module tf_rr (
    input clk,
    input rst_n,

    // load command
    input          cmd_valid,
    output         cmd_ready,
    // only the descriptor fields of rate recovery are used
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

    // engine load ports, valids one per engine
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

    // queues
    input [  7:0] qm_abort_mask,
    input [319:0] qm_harq_base
);

  `include "tf_defs.vh"

  localparam [2:0] RR_PASS_LOAD_CB = 3'd0;
  localparam [2:0] RR_PASS_FILL_CB = 3'd1;
  localparam [2:0] RR_PASS_OUT_CB = 3'd2;
  localparam [2:0] RR_PASS_LOAD_NAT = 3'd3;
  localparam [2:0] RR_PASS_FILL_NAT = 3'd4;

  localparam [3:0] FILL_IDLE = 4'd0;
  localparam [3:0] FILL_GEOMETRY = 4'd1;
  localparam [3:0] FILL_SEARCH = 4'd2;
  localparam [3:0] FILL_PLACE = 4'd3;
  localparam [3:0] FILL_PASS = 4'd4;
  localparam [3:0] FILL_REQUEST = 4'd5;
  localparam [3:0] FILL_RUN = 4'd6;
  localparam [3:0] FILL_FINISH = 4'd7;
  localparam [3:0] FILL_QUIESCE = 4'd8;
  localparam [3:0] FILL_HANDOFF = 4'd9;

  localparam [1:0] DRAIN_IDLE = 2'd0;
  localparam [1:0] DRAIN_RUN = 2'd1;
  localparam [1:0] DRAIN_WAIT = 2'd2;

  localparam [11:0] READ_CHUNK = 12'd1024;
  localparam WRITE_FIFO_DEPTH = 8;
  localparam WRITE_FIFO_RESERVE = 4;

  // job word fields
  localparam DESC = TF_JOB_DESC_LSB;

  wire [1:0] cmd_format = cmd_job[DESC+TF_D0_FORMAT_LSB+:TF_D0_FORMAT_WIDTH];
  wire [1:0] cmd_harq = cmd_job[DESC+TF_D0_HARQ_LSB+:TF_D0_HARQ_WIDTH];
  wire [13:0] cmd_k = cmd_job[DESC+32*TF_DW_K+:TF_K_WIDTH];
  wire [13:0] cmd_filler = cmd_job[DESC+32*TF_DW_K+TF_D1_FILLER_LSB+:TF_K_WIDTH];
  wire [19:0] cmd_e = cmd_job[DESC+32*TF_DW_E+:TF_E_WIDTH];
  wire [14:0] cmd_k0 = cmd_job[DESC+32*TF_DW_K0+:TF_K0_WIDTH];
  wire [26:0] cmd_input_low = cmd_job[DESC+32*TF_DW_IN_LO+5+:27];
  wire [7:0] cmd_input_high = cmd_job[DESC+32*TF_DW_IN_HI+:8];
  wire [18:0] cmd_harq_in = cmd_job[DESC+32*TF_DW_HARQ_IN+5+:19];
  wire [18:0] cmd_harq_out = cmd_job[DESC+32*TF_DW_HARQ_OUT+5+:19];
  wire [2:0] cmd_queue = cmd_job[TF_JOB_HANDLE_LSB+TF_JOB_ENTRY_WIDTH+:TF_QUEUE_WIDTH];
  wire [39:0] cmd_harq_base = qm_harq_base[40*cmd_queue+:40];

  // fill side job
  reg [3:0] fill_state;
  reg fill_buffer;
  reg [2:0] fill_queue;
  reg [1:0] fill_engine;
  reg fill_slot;
  reg fill_natural;
  reg fill_combine;
  reg fill_harq_out;
  reg [13:0] fill_k;
  reg [13:0] fill_filler;
  reg [19:0] fill_e;
  reg [14:0] fill_k0;
  reg [39:0] fill_input_addr;
  reg [39:0] fill_harq_in_addr;
  reg [39:0] fill_harq_out_addr;
  reg [159:0] fill_colperm;
  reg [3:0] fill_status;
  reg fill_cancelled;

  // geometry
  reg [13:0] geo_entries;
  reg [8:0] geo_rows;
  reg [13:0] geo_kp;
  reg [4:0] geo_dummies;
  reg [9:0] geo_ncb_beats;
  reg [13:0] geo_null_limit;
  reg geo_stream;
  reg [11:0] geo_natural_beats;
  reg [15:0] geo_input_beats;
  reg geo_part;
  reg [13:0] geo_index;
  reg [13:0] geo_column_start;
  reg [4:0] geo_column;
  reg [2:0] geo_bit;
  reg [8:0] geo_row;
  reg [14:0] geo_position;
  reg [4:0] geo_lane;

  // pass sequence
  reg [2:0] pass_kind;
  reg pass_output;
  reg [1:0] pass_segment;
  reg pass_start;

  // interlocks
  wire fill_idle;
  wire fill_pass_done;
  reg [5:0] read_outstanding;
  reg read_shown;
  reg [12:0] write_owed;
  reg [3:0] write_pending[0:1];
  reg [3:0] write_error[0:1];
  reg [1:0] drain_state;

  wire cmd_load = cmd_valid && !cmd_cancel && (fill_state == FILL_IDLE);
  wire cmd_match_fill = cmd_valid && cmd_cancel && (fill_state != FILL_IDLE) && !fill_cancelled &&
      (cmd_engine == fill_engine) && (cmd_slot == fill_slot);

  assign cmd_ready = cmd_cancel || (fill_state == FILL_IDLE);

  // read response checks
  wire read_beat = dma_rd_valid && rr_rd_ready;
  reg read_first;
  wire read_error = read_beat && (dma_rd_status != TF_DMA_STATUS_OK);
  wire [3:0] read_error_status = (dma_rd_status == TF_DMA_STATUS_BUS) ? TF_STATUS_BUS :
      (read_first && fill_combine) ? TF_STATUS_HARQ : TF_STATUS_WINDOW;

  wire fill_abort = qm_abort_mask[fill_queue];
  wire fill_active = (fill_state != FILL_IDLE) && (fill_state != FILL_QUIESCE);
  wire fill_fault = fill_active && (read_error || cmd_match_fill ||
                                    (fill_abort && (fill_status == TF_STATUS_OK)));
  wire fill_stop = (fill_state == FILL_QUIESCE);
  wire fill_quiet = fill_idle && (read_outstanding == 6'd0) && !read_shown &&
      (write_owed == 13'd0) && (write_pending[fill_buffer] == 4'd0);
  wire drain_take = (fill_state == FILL_HANDOFF) && (drain_state == DRAIN_IDLE) && !fill_fault;

  // derived geometry of the command's block
  wire [13:0] geo_entries_next = fill_k + 14'd4;
  wire [8:0] geo_rows_next = geo_entries_next[13:5] + {8'd0, (geo_entries_next[4:0] != 5'd0)};
  wire [13:0] geo_kp_next = {geo_rows_next, 5'd0};
  wire [15:0] geo_triple = {1'b0, geo_entries_next, 1'b0} + {2'b00, geo_entries_next};
  wire [15:0] geo_usable = geo_triple - {1'b0, fill_filler, 1'b0};
  wire [20:0] geo_e_margin = {1'b0, fill_e} + 21'd15;
  wire [10:0] geo_natural_beats_next = geo_triple[15:5] + {10'd0, (geo_triple[4:0] != 5'd0)};
  wire [15:0] geo_e_beats = {1'b0, fill_e[19:5]} + {15'd0, (fill_e[4:0] != 5'd0)};
  wire geo_part_next = (fill_k0 >= {1'b0, geo_kp_next});
  wire [13:0] geo_b_index = fill_k0[14:1] - geo_kp_next[13:1];

  // column search, one bit per cycle
  wire [13:0] geo_trial = geo_column_start + ({5'd0, geo_rows} << geo_bit);
  wire geo_trial_fits = (geo_trial <= geo_index);
  wire [8:0] geo_in_column = geo_index[8:0] - geo_column_start[8:0];
  wire [8:0] geo_row_next = geo_in_column & (geo_part ? 9'h1f8 : 9'h1f0);
  wire [13:0] geo_window_index = geo_column_start + {5'd0, geo_row_next};
  wire [14:0] geo_position_next = geo_part ? {1'b0, geo_kp} + {geo_window_index, 1'b0} :
      {1'b0, geo_window_index};

  // HARQ output requests
  wire [14:0] out_aligned = {geo_position[14:5], 5'd0};
  wire [39:0] out_request_addr = fill_harq_out_addr +
      ((fill_natural || pass_segment == 2'd1) ? 40'd0 : {25'd0, out_aligned});
  wire [11:0] out_request_beats = fill_natural ? geo_natural_beats :
      (pass_segment == 2'd0) ? {2'b00, geo_ncb_beats - out_aligned[14:5]} :
      (pass_segment == 2'd1) ? {2'b00, out_aligned[14:5]} : 12'd1;
  wire out_request_used = fill_natural ? (pass_segment == 2'd0) :
      (pass_segment == 2'd0) || ((pass_segment == 2'd1) && (out_aligned != 15'd0)) ||
      ((pass_segment == 2'd2) && (geo_position[4:0] != 5'd0));

  wire write_request_room;
  wire write_request_push = (fill_state == FILL_REQUEST) && pass_output && out_request_used &&
      write_request_room;
  wire write_request_step = (fill_state == FILL_REQUEST) && (!out_request_used || write_request_room);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_state         <= FILL_IDLE;
      fill_buffer        <= 1'b0;
      fill_queue         <= 3'd0;
      fill_engine        <= 2'd0;
      fill_slot          <= 1'b0;
      fill_natural       <= 1'b0;
      fill_combine       <= 1'b0;
      fill_harq_out      <= 1'b0;
      fill_k             <= 14'd0;
      fill_filler        <= 14'd0;
      fill_e             <= 20'd0;
      fill_k0            <= 15'd0;
      fill_input_addr    <= 40'd0;
      fill_harq_in_addr  <= 40'd0;
      fill_harq_out_addr <= 40'd0;
      fill_colperm       <= 160'd0;
      fill_status        <= TF_STATUS_OK;
      fill_cancelled     <= 1'b0;
      geo_entries        <= 14'd0;
      geo_rows           <= 9'd0;
      geo_kp             <= 14'd0;
      geo_dummies        <= 5'd0;
      geo_ncb_beats      <= 10'd0;
      geo_null_limit     <= 14'd0;
      geo_stream         <= 1'b0;
      geo_natural_beats  <= 12'd0;
      geo_input_beats    <= 16'd0;
      geo_part           <= 1'b0;
      geo_index          <= 14'd0;
      geo_column_start   <= 14'd0;
      geo_column         <= 5'd0;
      geo_bit            <= 3'd0;
      geo_row            <= 9'd0;
      geo_position       <= 15'd0;
      geo_lane           <= 5'd0;
      pass_kind          <= RR_PASS_LOAD_CB;
      pass_output        <= 1'b0;
      pass_segment       <= 2'd0;
      pass_start         <= 1'b0;
    end else begin
      pass_start <= 1'b0;

      // faults while the job is open
      if (fill_active) begin
        if (read_error && fill_status == TF_STATUS_OK) begin
          fill_status <= read_error_status;
        end else if (fill_abort && fill_status == TF_STATUS_OK) begin
          fill_status <= TF_STATUS_ABORTED;
        end
      end
      if (cmd_match_fill) begin
        fill_cancelled <= 1'b1;
      end

      case (fill_state)
        FILL_IDLE: begin
          if (cmd_load) begin
            fill_state <= FILL_GEOMETRY;
            fill_queue <= cmd_queue;
            fill_engine <= cmd_engine;
            fill_slot <= cmd_slot;
            fill_natural <= (cmd_format == TF_FORMAT_NATURAL);
            fill_combine <= (cmd_harq == TF_HARQ_COMBINE);
            fill_harq_out <= (cmd_harq == TF_HARQ_COMBINE) || (cmd_harq == TF_HARQ_STORE);
            fill_k <= cmd_k;
            fill_filler <= cmd_filler;
            fill_e <= cmd_e;
            fill_k0 <= cmd_k0;
            fill_input_addr <= {cmd_input_high, cmd_input_low, 5'd0};
            fill_harq_in_addr <= cmd_harq_base + {16'd0, cmd_harq_in, 5'd0};
            fill_harq_out_addr <= cmd_harq_base + {16'd0, cmd_harq_out, 5'd0};
            fill_colperm <= cmd_job[TF_JOB_SET_LSB+TF_SET_COLPERM_LSB+:160];
            fill_status <= TF_STATUS_OK;
            fill_cancelled <= 1'b0;
          end
        end

        FILL_GEOMETRY: begin
          geo_entries <= geo_entries_next;
          geo_rows <= geo_rows_next;
          geo_kp <= geo_kp_next;
          geo_dummies <= geo_kp_next[4:0] - geo_entries_next[4:0];
          geo_ncb_beats <= {geo_rows_next, 1'b0} + {1'b0, geo_rows_next};
          geo_null_limit <= {9'd0, geo_kp_next[4:0] - geo_entries_next[4:0]} + fill_filler;
          geo_stream <= (geo_e_margin <= {5'd0, geo_usable});
          geo_natural_beats <= {1'b0, geo_natural_beats_next};
          geo_input_beats <= fill_natural ? {5'd0, geo_natural_beats_next} : geo_e_beats;
          geo_part <= geo_part_next;
          geo_index <= geo_part_next ? geo_b_index : fill_k0[13:0];
          geo_column_start <= 14'd0;
          geo_column <= 5'd0;
          geo_bit <= 3'd4;
          fill_state <= FILL_SEARCH;
        end

        FILL_SEARCH: begin
          if (geo_trial_fits) begin
            geo_column_start <= geo_trial;
            geo_column[geo_bit] <= 1'b1;
          end
          geo_bit <= geo_bit - 3'd1;
          if (geo_bit == 3'd0) begin
            fill_state <= FILL_PLACE;
          end
        end

        FILL_PLACE: begin
          geo_row <= geo_row_next;
          geo_position <= geo_position_next;
          geo_lane <= fill_k0[4:0] - geo_position_next[4:0];
          pass_kind <= fill_natural ?
              (fill_combine ? RR_PASS_LOAD_NAT : RR_PASS_FILL_NAT) :
              (fill_combine ? RR_PASS_LOAD_CB : RR_PASS_FILL_CB);
          fill_state <= FILL_PASS;
        end

        FILL_PASS: begin
          pass_output <= fill_harq_out && ((pass_kind == RR_PASS_FILL_NAT) ||
                                           (pass_kind == RR_PASS_OUT_CB) ||
                                           ((pass_kind == RR_PASS_FILL_CB) && geo_stream));
          pass_segment <= 2'd0;
          fill_state <= FILL_REQUEST;
        end

        FILL_REQUEST: begin
          if (!pass_output) begin
            pass_start <= 1'b1;
            fill_state <= FILL_RUN;
          end else if (write_request_step) begin
            pass_segment <= pass_segment + 2'd1;
            if (pass_segment == 2'd2) begin
              pass_start <= 1'b1;
              fill_state <= FILL_RUN;
            end
          end
        end

        FILL_RUN: begin
          if (fill_pass_done) begin
            fill_state <= FILL_PASS;
            case (pass_kind)
              RR_PASS_LOAD_CB: pass_kind <= RR_PASS_FILL_CB;
              RR_PASS_LOAD_NAT: pass_kind <= RR_PASS_FILL_NAT;
              RR_PASS_FILL_CB: begin
                if (fill_harq_out && !geo_stream) begin
                  pass_kind <= RR_PASS_OUT_CB;
                end else begin
                  fill_state <= FILL_FINISH;
                end
              end
              default: fill_state <= FILL_FINISH;
            endcase
          end
        end

        FILL_FINISH: begin
          if (read_outstanding == 6'd0) begin
            fill_state <= FILL_HANDOFF;
          end
        end

        FILL_HANDOFF: begin
          if (drain_take) begin
            fill_state  <= FILL_IDLE;
            fill_buffer <= !fill_buffer;
          end
        end

        FILL_QUIESCE: begin
          if (fill_quiet) begin
            fill_state <= fill_cancelled ? FILL_IDLE : FILL_HANDOFF;
          end
        end

        default: fill_state <= FILL_IDLE;
      endcase

      if (fill_fault) begin
        fill_state <= FILL_QUIESCE;
      end
    end
  end

  // read requests: the HARQ input first, then the input in chunks
  wire [11:0] geo_natural_beats_or_ncb = fill_natural ? geo_natural_beats : {2'b00, geo_ncb_beats};
  reg read_harq_left;
  reg [15:0] read_input_left;
  reg [39:0] read_input_addr;
  reg read_enabled;

  wire [11:0] read_chunk = (read_input_left > {4'd0, READ_CHUNK}) ? READ_CHUNK :
      read_input_left[11:0];
  wire read_more = read_harq_left || (read_input_left != 16'd0);
  wire read_accept = rr_rd_req_valid && dma_rd_req_ready;

  assign rr_rd_req_valid  = read_shown || (read_enabled && read_more && !fill_stop);
  assign rr_rd_req_queue  = fill_queue;
  assign rr_rd_req_region = read_harq_left ? TF_DMA_REGION_HARQ : TF_DMA_REGION_WINDOW;
  assign rr_rd_req_addr   = read_harq_left ? fill_harq_in_addr : read_input_addr;
  assign rr_rd_req_beats  = read_harq_left ? geo_natural_beats_or_ncb : read_chunk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_harq_left   <= 1'b0;
      read_input_left  <= 16'd0;
      read_input_addr  <= 40'd0;
      read_enabled     <= 1'b0;
      read_shown       <= 1'b0;
      read_outstanding <= 6'd0;
      read_first       <= 1'b0;
    end else begin
      read_shown <= rr_rd_req_valid && !dma_rd_req_ready;
      if (fill_state == FILL_PLACE) begin
        read_harq_left  <= fill_combine;
        read_input_left <= geo_input_beats;
        read_input_addr <= fill_input_addr;
        read_enabled    <= 1'b1;
        read_first      <= 1'b1;
      end else if (fill_state == FILL_IDLE) begin
        read_enabled <= 1'b0;
      end else if (read_accept) begin
        if (read_harq_left) begin
          read_harq_left <= 1'b0;
        end else begin
          read_input_left <= read_input_left - {4'd0, read_chunk};
          read_input_addr <= read_input_addr + {23'd0, read_chunk, 5'd0};
        end
      end
      if (read_beat && dma_rd_last) begin
        read_first <= 1'b0;
      end
      read_outstanding <= read_outstanding + {5'd0, read_accept} - {5'd0, read_beat && dma_rd_last};
    end
  end

  // fill pipeline
  wire         fill_beat_ready;
  wire         write_fifo_room;
  wire         fill_out_valid;
  wire [255:0] fill_out_data;
  wire [ 31:0] fill_out_strb;
  wire [ 47:0] fill_read_enable;
  wire [479:0] fill_read_address;
  wire [383:0] fill_read_data;
  wire [ 47:0] fill_write_enable;
  wire [479:0] fill_write_address;
  wire [383:0] fill_write_data;
  wire         fill_special_write;
  wire [  7:0] fill_special_write_data;
  wire [  7:0] fill_special_data;

  assign rr_rd_ready = (fill_state == FILL_QUIESCE) || fill_beat_ready;

  tf_rr_fill u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .pass_start(pass_start),
      .pass_kind(pass_kind),
      .pass_output(pass_output),
      .pass_combine(fill_combine),
      .pass_pulls            (((pass_kind == RR_PASS_LOAD_CB) || (pass_kind == RR_PASS_LOAD_NAT)) ?
                              {4'd0, geo_natural_beats_or_ncb} :
                              (pass_kind == RR_PASS_OUT_CB) ? 16'd0 : geo_input_beats),
      .pass_limit(fill_e),
      .stop(fill_stop),
      .pass_done(fill_pass_done),
      .fill_idle(fill_idle),
      .rows(geo_rows),
      .kp(geo_kp),
      .dummies(geo_dummies),
      .null_limit(geo_null_limit),
      .entries(geo_entries),
      .colperm(fill_colperm),
      .first_part(geo_part),
      .first_column(geo_column),
      .first_row(geo_row),
      .first_position(geo_position),
      .first_lane(geo_lane),
      .beat_valid(dma_rd_valid && (fill_state != FILL_QUIESCE)),
      .beat_ready(fill_beat_ready),
      .beat_data(dma_rd_data),
      .out_room(write_fifo_room),
      .out_valid(fill_out_valid),
      .out_data(fill_out_data),
      .out_strb(fill_out_strb),
      .buf_read_enable(fill_read_enable),
      .buf_read_address(fill_read_address),
      .buf_read_data(fill_read_data),
      .buf_write_enable(fill_write_enable),
      .buf_write_address(fill_write_address),
      .buf_write_data(fill_write_data),
      .buf_special_write(fill_special_write),
      .buf_special_write_data(fill_special_write_data),
      .buf_special_data(fill_special_data)
  );

  // HARQ write requests, their beat counts and owners
  wire        request_valid;
  wire [55:0] request_head;
  wire        length_valid;
  wire [11:0] length_head;
  wire        owner_valid;
  wire        owner_head;
  wire        request_in_ready;
  wire        length_in_ready;
  wire        write_last_accept;
  wire        write_fifo_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        owner_in_ready;
  wire [ 2:0] request_count;
  wire [ 3:0] length_count;
  wire [ 3:0] owner_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign write_request_room = request_in_ready && length_in_ready;

  tf_fifo #(
      .WIDTH(56),
      .DEPTH(4)
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (write_request_push),
      .in_ready (request_in_ready),
      .in_data  ({fill_buffer, fill_queue, out_request_addr, out_request_beats}),
      .out_valid(request_valid),
      .out_ready(dma_wr_req_ready),
      .out_data (request_head),
      .count    (request_count)
  );

  wire write_request_accept = request_valid && dma_wr_req_ready;

  assign rr_wr_req_valid  = request_valid;
  assign rr_wr_req_queue  = request_head[54:52];
  assign rr_wr_req_region = TF_DMA_REGION_HARQ;
  assign rr_wr_req_addr   = request_head[51:12];
  assign rr_wr_req_beats  = request_head[11:0];

  tf_fifo #(
      .WIDTH(12),
      .DEPTH(8)
  ) u_lengths (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (write_request_push),
      .in_ready (length_in_ready),
      .in_data  (out_request_beats),
      .out_valid(length_valid),
      .out_ready(write_last_accept),
      .out_data (length_head),
      .count    (length_count)
  );

  tf_fifo #(
      .WIDTH(1),
      .DEPTH(8)
  ) u_owners (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (write_request_accept),
      .in_ready (owner_in_ready),
      .in_data  (request_head[55]),
      .out_valid(owner_valid),
      .out_ready(dma_wr_resp_valid),
      .out_data (owner_head),
      .count    (owner_count)
  );

  // HARQ write data, with zero-strobe beats for an abandoned request
  wire         pad_push = (fill_state == FILL_QUIESCE) && fill_idle && (write_owed != 13'd0) &&
      write_fifo_in_ready;
  wire data_push = fill_out_valid || pad_push;
  wire data_valid;
  wire [287:0] data_head;
  wire [3:0] data_count;
  reg [11:0] write_beat;

  assign write_fifo_room = (data_count <= WRITE_FIFO_DEPTH - WRITE_FIFO_RESERVE);

  tf_fifo #(
      .WIDTH(288),
      .DEPTH(WRITE_FIFO_DEPTH)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (data_push),
      .in_ready (write_fifo_in_ready),
      .in_data  (fill_out_valid ? {fill_out_strb, fill_out_data} : 288'd0),
      .out_valid(data_valid),
      .out_ready(dma_wr_ready && length_valid),
      .out_data (data_head),
      .count    (data_count)
  );

  wire write_data_accept = data_valid && length_valid && dma_wr_ready;
  assign write_last_accept = write_data_accept && (write_beat == length_head - 12'd1);

  assign rr_wr_valid = data_valid && length_valid;
  assign rr_wr_data = data_head[255:0];
  assign rr_wr_strb = data_head[287:256];
  assign rr_wr_last = (write_beat == length_head - 12'd1);
  assign rr_wr_resp_ready = 1'b1;

  wire [3:0] write_response_status = (dma_wr_resp_status == TF_DMA_STATUS_BUS) ? TF_STATUS_BUS :
      TF_STATUS_HARQ;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_beat       <= 12'd0;
      write_owed       <= 13'd0;
      write_pending[0] <= 4'd0;
      write_pending[1] <= 4'd0;
      write_error[0]   <= TF_STATUS_OK;
      write_error[1]   <= TF_STATUS_OK;
    end else begin
      if (write_data_accept) begin
        write_beat <= write_last_accept ? 12'd0 : write_beat + 12'd1;
      end

      write_owed <= write_owed + (write_request_push ? {1'b0, out_request_beats} : 13'd0) -
          {12'd0, data_push};

      if (cmd_load) begin
        write_error[fill_buffer] <= TF_STATUS_OK;
      end
      if (dma_wr_resp_valid && owner_valid && dma_wr_resp_status != TF_DMA_STATUS_OK &&
          write_error[owner_head] == TF_STATUS_OK) begin
        write_error[owner_head] <= write_response_status;
      end

      write_pending[0] <= write_pending[0] + {3'd0, write_request_push && !fill_buffer} -
          {3'd0, dma_wr_resp_valid && owner_valid && !owner_head};
      write_pending[1] <= write_pending[1] + {3'd0, write_request_push && fill_buffer} -
          {3'd0, dma_wr_resp_valid && owner_valid && owner_head};
    end
  end

  // drain side job
  reg [2:0] drain_queue;
  reg [1:0] drain_engine;
  reg drain_slot;
  reg drain_buffer;
  reg [10:0] drain_m;
  reg [13:0] drain_filler;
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
      write_error[drain_buffer];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_state     <= DRAIN_IDLE;
      drain_queue     <= 3'd0;
      drain_engine    <= 2'd0;
      drain_slot      <= 1'b0;
      drain_buffer    <= 1'b0;
      drain_m         <= 11'd0;
      drain_filler    <= 14'd0;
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
            drain_m         <= fill_k[13:3];
            drain_filler    <= fill_filler;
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
          if (write_pending[drain_buffer] == 4'd0) begin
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
  wire [ 47:0] drain_read_enable;
  wire [479:0] drain_read_address;
  wire [383:0] drain_read_data;
  wire [  7:0] drain_special_data;

  tf_rr_drain u_drain (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (drain_start),
      .stop            (drain_stop),
      .subblock_length (drain_m),
      .dummies         (drain_dummies),
      .filler          (drain_filler),
      .engine          (drain_engine),
      .slot            (drain_slot),
      .drain_busy      (drain_busy),
      .buf_read_enable (drain_read_enable),
      .buf_read_address(drain_read_address),
      .buf_read_data   (drain_read_data),
      .buf_special_data(drain_special_data),
      .load_valid      (load_valid),
      .load_ready      (load_ready),
      .load_slot       (load_slot),
      .load_bank       (load_bank),
      .load_word       (load_word),
      .load_data       (load_data),
      .load_tail_valid (load_tail_valid),
      .load_tail_data  (load_tail_data)
  );

  // soft buffers, the fill owns fill_buffer and the drain the other one
  wire [383:0] buffer_read_data   [0:1];
  wire [  7:0] buffer_special_data[0:1];

  genvar buffer;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_buffer
      wire buffer_fill = (fill_buffer == buffer);

      tf_rr_buffer u_buffer (
          .clk               (clk),
          .rst_n             (rst_n),
          .read_enable       (buffer_fill ? fill_read_enable : drain_read_enable),
          .read_address      (buffer_fill ? fill_read_address : drain_read_address),
          .read_data         (buffer_read_data[buffer]),
          .write_enable      (buffer_fill ? fill_write_enable : 48'd0),
          .write_address     (fill_write_address),
          .write_data        (fill_write_data),
          .special_write     (buffer_fill && fill_special_write),
          .special_write_data(fill_special_write_data),
          .special_data      (buffer_special_data[buffer])
      );
    end
  endgenerate

  assign fill_read_data     = buffer_read_data[fill_buffer];
  assign fill_special_data  = buffer_special_data[fill_buffer];
  assign drain_read_data    = buffer_read_data[!fill_buffer];
  assign drain_special_data = buffer_special_data[!fill_buffer];

endmodule
