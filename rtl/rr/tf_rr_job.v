// Fill side of the load path. We take a load command, derive the block
// geometry and the k0 window, run the fill passes in turn and issue the read
// requests and HARQ write requests of the job. A fault, abort or cancel stops
// the passes at once, and the job quiesces before it goes to the drain or is
// dropped.
module tf_rr_job (
    input clk,
    input rst_n,

    // load command
    input          cmd_valid,
    input          cmd_cancel,
    // rate recovery fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input  [743:0] cmd_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [  1:0] cmd_engine,
    input          cmd_slot,
    output         job_idle,
    input  [  7:0] eng_table_known,
    input  [  7:0] eng_table_ok,
    input  [  7:0] qm_abort_mask,
    input  [319:0] qm_harq_base,

    // read requests and beats
    output        rr_rd_req_valid,
    input         dma_rd_req_ready,
    output [ 2:0] rr_rd_req_queue,
    output        rr_rd_req_region,
    output [39:0] rr_rd_req_addr,
    output [11:0] rr_rd_req_beats,
    input         dma_rd_valid,
    output        rr_rd_ready,
    input         dma_rd_last,
    input  [ 1:0] dma_rd_status,

    // fill pipeline
    output reg [  2:0] pass_kind,
    output reg         pass_start,
    output reg         pass_output,
    output             pass_fold,
    output reg         fill_combine,
    output     [ 15:0] pass_pulls,
    output reg [ 19:0] fill_e,
    output             fill_stop,
    input              fill_pass_done,
    input              fill_idle,
    input              fill_beat_ready,
    output             fill_beat_valid,
    output             fill_from_symbols,
    output reg [  8:0] geo_rows,
    output reg [ 13:0] geo_kp,
    output reg [  4:0] geo_dummies,
    output reg [ 13:0] geo_null_limit,
    output reg [ 13:0] geo_entries,
    output reg [159:0] fill_colperm,
    output reg         geo_part,
    output reg [  4:0] geo_column,
    output reg [  8:0] geo_row,
    output reg [ 14:0] geo_position,
    output reg [  4:0] geo_lane,
    output reg [ 15:0] geo_usable,

    // symbol input
    output            symbols_start,
    output reg        fill_symbols,
    output reg [18:0] geo_symbols,
    output reg [ 2:0] fill_modulation,
    output reg [ 1:0] fill_correction,
    input             symbols_closed,
    input             symbols_beat_ready,
    output            symbols_beat_valid,

    // HARQ writes
    output        write_request_push,
    output [55:0] write_request,
    input         write_request_room,
    input         writes_quiet,
    output        job_start,
    output        pad_enable,

    // handoff to the drain
    input             drain_idle,
    output            drain_take,
    output reg        fill_buffer,
    output reg [ 2:0] fill_queue,
    output reg [ 1:0] fill_engine,
    output reg        fill_slot,
    output     [10:0] fill_m,
    output reg [13:0] fill_filler,
    output reg [ 3:0] fill_status
);

  `include "tf_defs.vh"

  `include "tf_rr_pass.vh"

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
  localparam [3:0] FILL_CLAMP = 4'd10;
  localparam [3:0] FILL_ORIGIN = 4'd11;

  localparam [11:0] READ_CHUNK = 12'd1024;

  // inverses of 3 and 5 modulo 2^19
  localparam [18:0] INVERSE_3 = 19'd174763;
  localparam [18:0] INVERSE_5 = 19'd314573;

  // job word fields
  localparam DESC = TF_JOB_DESC_LSB;

  wire [1:0] cmd_format = cmd_job[DESC+TF_D0_FORMAT_LSB+:TF_D0_FORMAT_WIDTH];
  wire [1:0] cmd_harq = cmd_job[DESC+TF_D0_HARQ_LSB+:TF_D0_HARQ_WIDTH];
  wire cmd_qpp = (cmd_job[DESC+TF_D0_ILV_BIT] == TF_ILV_QPP);
  wire [2:0] cmd_modulation = cmd_job[DESC+TF_D0_MOD_LSB+:TF_D0_MOD_WIDTH];
  wire [1:0] cmd_correction = cmd_job[TF_JOB_SET_LSB+TF_SET_CORR_LSB+:2];
  wire [13:0] cmd_f1 = cmd_job[DESC+32*TF_DW_QPP+:TF_K_WIDTH];
  wire [13:0] cmd_f2 = cmd_job[DESC+32*TF_DW_QPP+TF_QPP_F2_LSB+:TF_K_WIDTH];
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

  // job
  reg [3:0] fill_state;
  reg [13:0] fill_k;
  reg fill_natural;
  reg fill_harq_out;
  reg [14:0] fill_k0;
  reg [39:0] fill_input_addr;
  reg [39:0] fill_harq_in_addr;
  reg [39:0] fill_harq_out_addr;
  reg fill_cancelled;

  // geometry
  reg [9:0] geo_ncb_beats;
  reg [11:0] geo_natural_beats;
  reg [15:0] geo_input_beats;
  reg [16:0] geo_read_beats;
  reg [13:0] geo_index;
  reg [13:0] geo_column_start;
  reg [2:0] geo_bit;

  // pass sequence
  reg [1:0] pass_segment;

  // reads
  reg [7:0] read_outstanding;
  reg read_shown;

  wire cmd_load = cmd_valid && !cmd_cancel && (fill_state == FILL_IDLE);
  wire cmd_match_fill = cmd_valid && cmd_cancel && (fill_state != FILL_IDLE) && !fill_cancelled &&
      (cmd_engine == fill_engine) && (cmd_slot == fill_slot);

  assign job_idle = (fill_state == FILL_IDLE);
  assign fill_m = fill_k[13:3];
  assign job_start = cmd_load;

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
  wire fill_quiet = fill_idle && (read_outstanding == 8'd0) && !read_shown && writes_quiet &&
      symbols_closed;

  assign fill_stop  = (fill_state == FILL_QUIESCE);
  assign drain_take = (fill_state == FILL_HANDOFF) && drain_idle && !fill_fault;
  assign pad_enable = fill_stop && fill_idle;

  // block geometry
  wire [13:0] geo_entries_next = fill_k + 14'd4;
  wire [8:0] geo_rows_next = geo_entries_next[13:5] + {8'd0, (geo_entries_next[4:0] != 5'd0)};
  wire [13:0] geo_kp_next = {geo_rows_next, 5'd0};
  wire [15:0] geo_triple = {1'b0, geo_entries_next, 1'b0} + {2'b00, geo_entries_next};
  wire [15:0] geo_usable_next = geo_triple - {1'b0, fill_filler, 1'b0};
  wire [10:0] geo_natural_beats_next = geo_triple[15:5] + {10'd0, (geo_triple[4:0] != 5'd0)};
  wire [15:0] geo_e_beats = {1'b0, fill_e[19:5]} + {15'd0, (fill_e[4:0] != 5'd0)};
  wire geo_part_next = (fill_k0 >= {1'b0, geo_kp});
  wire [13:0] geo_b_index = fill_k0[14:1] - geo_kp[13:1];

  // We stream the HARQ output from the first fill lap when no add comes back
  // to the k0 window, that is when E plus the geo_lane positions of the k0
  // window before k0 fit into the non-null positions.
  wire [20:0] geo_e_reach = {1'b0, fill_e} + {16'd0, geo_lane};
  wire geo_stream = (geo_e_reach <= {5'd0, geo_usable});

  // The laps after the first one go through the fold store when there are
  // any and the non-null positions fit it.
  assign pass_fold = !fill_natural && (fill_e > {4'd0, geo_usable}) &&
      (geo_usable <= RR_FOLD_MAX);

  // Symbols of a format 2 job, E / 2b. E is a multiple of 2b, so the
  // division by 3 or 5 is exact and we do it as a multiplication by the
  // inverse modulo 2^19.
  wire [18:0] geo_half = fill_e[19:1];
  wire [18:0] geo_third = geo_half * INVERSE_3;
  wire [18:0] geo_fifth = geo_half * INVERSE_5;
  reg [18:0] geo_symbols_next;

  always @(*) begin
    case (fill_modulation)
      3'd0: geo_symbols_next = geo_half;
      3'd1: geo_symbols_next = {1'b0, geo_half[18:1]};
      3'd2: geo_symbols_next = geo_third;
      3'd3: geo_symbols_next = {2'b00, geo_half[18:2]};
      default: geo_symbols_next = geo_fifth;
    endcase
  end

  // column search, one bit per cycle
  wire [13:0] geo_trial = geo_column_start + ({5'd0, geo_rows} << geo_bit);
  wire geo_trial_fits = (geo_trial <= geo_index);
  wire [8:0] geo_in_column = geo_index[8:0] - geo_column_start[8:0];
  wire [8:0] geo_row_next = geo_in_column & (geo_part ? 9'h1f0 : 9'h1e0);
  wire [13:0] geo_window_index = geo_column_start + {5'd0, geo_row_next};
  wire [14:0] geo_position_next = geo_part ? {1'b0, geo_kp} + {geo_window_index, 1'b0} :
      {1'b0, geo_window_index};

  // QPP pair check. The HARQ output of a QPP job waits a few hundred cycles
  // for the verdict, because a pair that is not a permutation ends the job
  // with TABLE and the job must then write no output. A check still running
  // for an abandoned job is left to finish as stale.
  reg qpp_wanted;
  reg qpp_running;
  reg qpp_stale;
  reg qpp_known;
  reg qpp_ok;
  reg [13:0] qpp_f1;
  reg [13:0] qpp_f2;
  wire qpp_busy;
  wire qpp_done;
  wire qpp_permutation;
  wire qpp_start = qpp_wanted && !qpp_running && !qpp_busy && !cmd_load;
  reg fill_table;
  reg table_known;
  reg table_ok;
  wire verdict_known = qpp_known && (!fill_table || table_known);
  wire verdict_ok = qpp_ok && (!fill_table || table_ok);
  wire out_allowed = verdict_known && verdict_ok;
  wire out_refused = verdict_known && !verdict_ok;

  tf_qpp_check u_qpp (
      .clk              (clk),
      .rst_n            (rst_n),
      .check_start      (qpp_start),
      .check_k          (fill_k),
      .check_f1         (qpp_f1),
      .check_f2         (qpp_f2),
      .check_busy       (qpp_busy),
      .check_done       (qpp_done),
      .check_permutation(qpp_permutation)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qpp_wanted  <= 1'b0;
      qpp_running <= 1'b0;
      qpp_stale   <= 1'b0;
      qpp_known   <= 1'b0;
      qpp_ok      <= 1'b0;
      qpp_f1      <= 14'd0;
      qpp_f2      <= 14'd0;
    end else begin
      if (qpp_start) begin
        qpp_wanted  <= 1'b0;
        qpp_running <= 1'b1;
      end else if (qpp_done) begin
        qpp_running <= 1'b0;
      end

      if (cmd_load) begin
        qpp_wanted <= cmd_qpp;
        qpp_stale  <= qpp_running && !qpp_done;
        qpp_known  <= !cmd_qpp;
        qpp_ok     <= !cmd_qpp;
        qpp_f1     <= cmd_f1;
        qpp_f2     <= cmd_f2;
      end else if (qpp_done) begin
        qpp_stale <= 1'b0;
        if (!qpp_stale) begin
          qpp_known <= 1'b1;
          qpp_ok    <= qpp_permutation;
        end
      end
    end
  end

  // Table verdict of the engine slot of the job. The output of a table-mode
  // job waits for the table load of the engine for the same reason. The
  // engine takes the job in its command cycle, so the slot shows the table of
  // this job from the next cycle on.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_table  <= 1'b0;
      table_known <= 1'b0;
      table_ok    <= 1'b0;
    end else if (cmd_load) begin
      fill_table  <= !cmd_qpp;
      table_known <= 1'b0;
      table_ok    <= 1'b0;
    end else begin
      table_known <= eng_table_known[{fill_engine, fill_slot}];
      table_ok    <= eng_table_ok[{fill_engine, fill_slot}];
    end
  end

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

  // no new request once the queue of the job is reset
  assign write_request_push = (fill_state == FILL_REQUEST) && pass_output && out_allowed &&
      out_request_used && write_request_room && !fill_abort;
  assign write_request = {fill_buffer, fill_queue, out_request_addr, out_request_beats};
  wire write_request_step = (fill_state == FILL_REQUEST) && out_allowed &&
      (!out_request_used || write_request_room);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_state         <= FILL_IDLE;
      fill_buffer        <= 1'b0;
      fill_queue         <= 3'd0;
      fill_engine        <= 2'd0;
      fill_slot          <= 1'b0;
      fill_natural       <= 1'b0;
      fill_symbols       <= 1'b0;
      fill_modulation    <= 3'd0;
      fill_correction    <= 2'd0;
      geo_symbols        <= 19'd0;
      geo_read_beats     <= 17'd0;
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
      geo_usable         <= 16'd0;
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
            fill_symbols <= (cmd_format == TF_FORMAT_SYMBOLS);
            fill_modulation <= cmd_modulation;
            fill_correction <= cmd_correction;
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
          geo_usable <= geo_usable_next;
          geo_natural_beats <= {1'b0, geo_natural_beats_next};
          geo_input_beats <= fill_natural ? {5'd0, geo_natural_beats_next} : geo_e_beats;
          geo_symbols <= geo_symbols_next;
          fill_state <= FILL_CLAMP;
        end

        // Format 2 jobs skip the descriptor check of k0, so we start a k0 of
        // Ncb or more at position 0, where the wrap from Ncb - 1 lands.
        FILL_CLAMP: begin
          if (fill_symbols && (fill_k0 >= {geo_ncb_beats, 5'd0})) begin
            fill_k0 <= 15'd0;
          end
          geo_read_beats <= geo_symbols[18:2] + {16'd0, (geo_symbols[1:0] != 2'd0)};
          fill_state <= FILL_ORIGIN;
        end

        FILL_ORIGIN: begin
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
                                           (pass_kind == RR_PASS_BACK_CB) ||
                                           ((pass_kind == RR_PASS_FILL_CB) && geo_stream));
          pass_segment <= 2'd0;
          fill_state <= FILL_REQUEST;
        end

        FILL_REQUEST: begin
          if (!pass_output) begin
            pass_start <= 1'b1;
            fill_state <= FILL_RUN;
          end else if (out_refused) begin
            pass_output <= 1'b0;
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
                if (pass_fold) begin
                  pass_kind <= RR_PASS_BACK_CB;
                end else if (fill_harq_out && !geo_stream && !out_refused) begin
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
          if ((read_outstanding == 8'd0) && symbols_closed) begin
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

  // read requests, HARQ input first
  wire [11:0] geo_natural_beats_or_ncb = fill_natural ? geo_natural_beats : {2'b00, geo_ncb_beats};
  reg read_harq_left;
  reg [16:0] read_input_left;
  reg [39:0] read_input_addr;
  reg read_enabled;

  wire [11:0] read_chunk = (read_input_left > {5'd0, READ_CHUNK}) ? READ_CHUNK :
      read_input_left[11:0];
  wire read_more = read_harq_left || (read_input_left != 17'd0);
  wire read_accept = rr_rd_req_valid && dma_rd_req_ready;

  // A fault closes the reads of the job for good, also in the abort cycle
  // itself. A request already shown stays up until it is taken, and its beats
  // are dropped in FILL_QUIESCE, which waits for the last one.
  wire read_open = read_enabled && read_more && !fill_stop && !fill_abort;

  assign rr_rd_req_valid  = read_shown || read_open;
  assign rr_rd_req_queue  = fill_queue;
  assign rr_rd_req_region = read_harq_left ? TF_DMA_REGION_HARQ : TF_DMA_REGION_WINDOW;
  assign rr_rd_req_addr   = read_harq_left ? fill_harq_in_addr : read_input_addr;
  assign rr_rd_req_beats  = read_harq_left ? geo_natural_beats_or_ncb : read_chunk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_harq_left   <= 1'b0;
      read_input_left  <= 17'd0;
      read_input_addr  <= 40'd0;
      read_enabled     <= 1'b0;
      read_shown       <= 1'b0;
      read_outstanding <= 8'd0;
      read_first       <= 1'b0;
    end else begin
      read_shown <= rr_rd_req_valid && !dma_rd_req_ready;
      if (fill_fault || fill_state == FILL_IDLE) begin
        read_enabled <= 1'b0;
      end else if (fill_state == FILL_PLACE) begin
        read_enabled <= 1'b1;
      end

      if (fill_state == FILL_PLACE) begin
        read_harq_left  <= fill_combine;
        read_input_left <= fill_symbols ? geo_read_beats : {1'b0, geo_input_beats};
        read_input_addr <= fill_input_addr;
        read_first      <= 1'b1;
      end else if (read_accept) begin
        if (read_harq_left) begin
          read_harq_left <= 1'b0;
        end else begin
          read_input_left <= read_input_left - {5'd0, read_chunk};
          read_input_addr <= read_input_addr + {23'd0, read_chunk, 5'd0};
        end
      end
      if (read_beat && dma_rd_last) begin
        read_first <= 1'b0;
      end
      read_outstanding <= read_outstanding + {7'd0, read_accept} - {7'd0, read_beat && dma_rd_last};
    end
  end

  // Beats go to the fill or, for a symbol job past its HARQ input, to the
  // demapper. We drop every beat while the job quiesces.
  wire beat_symbols = fill_symbols && !(fill_combine && read_first);

  assign rr_rd_ready = fill_stop || (beat_symbols ? symbols_beat_ready : fill_beat_ready);
  assign fill_beat_valid = dma_rd_valid && !fill_stop && !beat_symbols;
  assign symbols_beat_valid = dma_rd_valid && !fill_stop && beat_symbols &&
      (dma_rd_status == TF_DMA_STATUS_OK);
  assign symbols_start = (fill_state == FILL_PLACE);
  assign fill_from_symbols = fill_symbols && (pass_kind == RR_PASS_FILL_CB);

  assign pass_pulls = ((pass_kind == RR_PASS_LOAD_CB) || (pass_kind == RR_PASS_LOAD_NAT)) ?
      {4'd0, geo_natural_beats_or_ncb} :
      ((pass_kind == RR_PASS_OUT_CB) || (pass_kind == RR_PASS_BACK_CB)) ? 16'd0 : geo_input_beats;

endmodule
