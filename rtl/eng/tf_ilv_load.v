// Table loader of an engine. A load reads pi through the DMA client of the
// engine, takes eight entries per cycle and splits every entry into
// {bank, address}. The pi entries go straight to their bank in tf_ilv_table,
// and the pi^-1 entries go to any bank, so they pass through a write network.
// A reuse load whose tag matches a valid set finishes at once.
module tf_ilv_load (
    input clk,
    input rst_n,

    // load request and outcome
    input          table_load_valid,
    // only the handle, K, the reuse flag and the table address are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  [743:0] table_load_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [  1:0] table_load_held,
    output         ilv_table_ready,
    output         ilv_table_error,
    output [  3:0] ilv_table_status,
    output         ilv_table_load_set,

    // tag invalidation
    input        invalidate_valid,
    input [ 2:0] invalidate_queue,
    input [39:0] invalidate_address,
    input [13:0] invalidate_k,
    input        invalidate_all_of_queue,

    // DMA client, read port
    output         table_rd_req_valid,
    input          table_rd_req_ready,
    output [  2:0] table_rd_req_queue,
    output         table_rd_req_region,
    output [ 39:0] table_rd_req_addr,
    output [ 11:0] table_rd_req_beats,
    input          table_rd_valid,
    output         table_rd_ready,
    input  [255:0] table_rd_data,
    input          table_rd_last,
    input  [  1:0] table_rd_status,

    input [7:0] qm_abort_mask,

    // table reads of the running half-iteration, steps t and t + 1 per bank
    input          table_read_enable,
    input          table_read_pair,
    input          table_read_set,
    input          table_read_inverse,
    input  [ 10:0] table_read_step,
    output [223:0] table_read_position
);

  `include "tf_defs.vh"

  localparam BANKS = TF_MAP_UNITS;
  localparam BANK_WIDTH = TF_POSITION_WIDTH - TF_SUBBLOCK_ADDR_WIDTH;
  localparam ADDR_WIDTH = TF_SUBBLOCK_ADDR_WIDTH;
  localparam POSITION_WIDTH = TF_POSITION_WIDTH;
  localparam ENTRY_WIDTH = 16;
  localparam GROUP = 8;
  localparam NET_WIDTH = ADDR_WIDTH + POSITION_WIDTH;
  localparam SLOT_WIDTH = 3;
  localparam NET_DEPTH = 16;
  localparam VALUE_WIDTH = TF_K_WIDTH + 1;
  localparam SETS = 2;
  localparam STATE_WIDTH = 3;
  localparam [STATE_WIDTH-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_WIDTH-1:0] STATE_MATCH = 3'd1;
  localparam [STATE_WIDTH-1:0] STATE_STREAM = 3'd3;
  localparam [STATE_WIDTH-1:0] STATE_SETTLE = 3'd4;
  localparam [STATE_WIDTH-1:0] STATE_FINISH = 3'd5;
  localparam [TF_K_WIDTH-1:0] GROUP_COUNT = GROUP;

  // We keep the beats requested and not yet taken within CREDIT, the read
  // buffer of a table client in tf_dma, so a burst never waits in tf_dma for
  // room that an aborted load would still have to make. A load opens with two
  // requests of up to 16 beats, and from the first beat on the requests end
  // at 8-beat boundaries and keep 24 to 32 beats in flight to hide the
  // request path.
  localparam BEAT_ADDR_WIDTH = TF_AXI_ADDR_WIDTH - 5;
  localparam CHUNK_WIDTH = 5;
  localparam CREDIT_WIDTH = 6;
  localparam [CREDIT_WIDTH-1:0] CREDIT = 6'd32;
  localparam [CHUNK_WIDTH-1:0] CHUNK_OPEN = 5'd16;
  localparam [CHUNK_WIDTH-1:0] CHUNK_STEADY = 5'd8;
  localparam OPEN_WIDTH = 6;

  // job fields
  localparam WORD_K_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_K;
  localparam WORD_TABLE_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_TABLE_LO;
  localparam REUSE_BIT = TF_JOB_DESC_LSB + TF_D0_REUSE_BIT;
  localparam QUEUE_LSB = TF_JOB_HANDLE_LSB + TF_JOB_ENTRY_WIDTH;

  wire [TF_QUEUE_WIDTH-1:0] job_queue = table_load_job[QUEUE_LSB+:TF_QUEUE_WIDTH];
  wire [TF_K_WIDTH-1:0] job_k = table_load_job[WORD_K_LSB+:TF_K_WIDTH];
  wire job_reuse = table_load_job[REUSE_BIT];
  wire [TF_AXI_ADDR_WIDTH-6:0] job_table_beat = table_load_job[WORD_TABLE_LSB+5+:TF_AXI_ADDR_WIDTH-5];

  reg [STATE_WIDTH-1:0] load_state;
  reg [TF_QUEUE_WIDTH-1:0] load_queue;
  reg [TF_AXI_ADDR_WIDTH-1:0] load_address;
  reg [TF_K_WIDTH-1:0] load_k;
  reg [ADDR_WIDTH-1:0] load_length;
  reg [ADDR_WIDTH-1:0] load_last_step;
  reg load_reuse;
  reg load_set;
  reg load_writing;
  reg load_invalidated;
  reg load_range_error;
  reg load_repeat_error;
  reg [TF_STATUS_WIDTH-1:0] load_dma_status;
  reg load_aborted;
  reg load_ready_q;
  reg load_error_q;
  reg [TF_STATUS_WIDTH-1:0] load_status_q;
  reg load_set_q;

  reg [SETS-1:0] tag_valid;
  reg [TF_QUEUE_WIDTH-1:0] tag_queue[0:SETS-1];
  reg [TF_AXI_ADDR_WIDTH-1:0] tag_address[0:SETS-1];
  reg [TF_K_WIDTH-1:0] tag_k[0:SETS-1];
  reg [SETS-1:0] tag_hit;
  reg [SETS-1:0] tag_dropped;

  // read requests
  reg [BEAT_ADDR_WIDTH-1:0] request_address;
  reg [TF_DMA_LEN_WIDTH-1:0] request_left;
  reg [CREDIT_WIDTH-1:0] request_credit_used;
  reg [OPEN_WIDTH-1:0] request_open;
  reg request_shown;
  reg request_steady;

  // beat and entry pipeline
  reg [TF_AXI_DATA_WIDTH-1:0] beat_data;
  reg beat_valid;
  reg beat_half;
  reg [TF_K_WIDTH-1:0] entry_remaining;
  reg [BANK_WIDTH-1:0] entry_bank;
  reg [ADDR_WIDTH-1:0] entry_step;

  reg [GROUP-1:0] entry_valid_s1;
  reg [GROUP*BANK_WIDTH-1:0] index_bank_s1;
  reg [GROUP*ADDR_WIDTH-1:0] index_step_s1;
  reg [GROUP*VALUE_WIDTH-1:0] value_s1;
  reg [GROUP-1:0] entry_valid_s2;
  reg [GROUP*BANK_WIDTH-1:0] index_bank_s2;
  reg [GROUP*ADDR_WIDTH-1:0] index_step_s2;
  reg [GROUP*(ADDR_WIDTH+1)-1:0] value_s2;
  reg [GROUP*2-1:0] bank_high_s2;
  reg [GROUP-1:0] entry_valid_s3;
  reg [GROUP*BANK_WIDTH-1:0] index_bank_s3;
  reg [GROUP*ADDR_WIDTH-1:0] index_step_s3;
  reg [GROUP*POSITION_WIDTH-1:0] position_s3;

  reg [GROUP-1:0] group_valid;
  reg [GROUP*BANK_WIDTH-1:0] group_bank;
  reg [GROUP*ADDR_WIDTH-1:0] group_step;
  reg [GROUP*VALUE_WIDTH-1:0] group_value;
  reg [GROUP-1:0] group_range;
  reg [BANK_WIDTH-1:0] next_bank;
  reg [ADDR_WIDTH-1:0] next_step;
  reg [ADDR_WIDTH+1:0] step_sum;
  reg [BANK_WIDTH-1:0] step_bank;
  wire [GROUP*(ADDR_WIDTH+1)-1:0] split_value_next;
  wire [GROUP*2-1:0] split_high_next;
  wire [GROUP*POSITION_WIDTH-1:0] split_position_next;

  wire advance;
  wire take;
  wire beat_accept;
  wire pipeline_empty;
  wire [GROUP-1:0] net_push;
  wire [GROUP*BANK_WIDTH-1:0] inverse_bank;
  wire [GROUP*NET_WIDTH-1:0] inverse_data;
  wire [BANKS-1:0] inverse_out_valid;
  wire [BANKS*NET_WIDTH-1:0] inverse_out_data;
  wire [BANKS-1:0] pi_pending;
  wire inverse_room;
  wire inverse_empty;
  wire [BANKS-1:0] bank_repeat;
  wire [ADDR_WIDTH:0] length_value;

  integer entry;
  integer set;

  assign length_value = {1'b0, load_length};

  // tag compares
  always @(*) begin
    for (set = 0; set < SETS; set = set + 1) begin
      tag_hit[set] = tag_valid[set] && (tag_queue[set] == load_queue) &&
          (tag_address[set] == load_address) && (tag_k[set] == load_k);
      tag_dropped[set] = invalidate_valid && (tag_queue[set] == invalidate_queue) &&
          (invalidate_all_of_queue ||
           ((tag_address[set] == invalidate_address) && (tag_k[set] == invalidate_k)));
    end
  end

  wire load_dropped = invalidate_valid && (load_queue == invalidate_queue) &&
      (invalidate_all_of_queue || ((load_address == invalidate_address) && (load_k == invalidate_k)));
  wire [SETS-1:0] reuse_hit = tag_hit & ~tag_dropped;
  wire [SETS-1:0] set_free = ~table_load_held;
  wire target_found = |set_free;
  wire target_set = (set_free[0] && (!tag_valid[0] || !set_free[1] || tag_valid[1])) ? 1'b0 : 1'b1;

  // abort and stop
  // An abort stops the requests in the cycle it is seen. A DMA error stops
  // them from the cycle after its beat, because the status is registered.
  wire load_abort = load_aborted || qm_abort_mask[load_queue];
  wire load_stop = load_abort || (load_dma_status != TF_STATUS_OK);

  // one request per burst, up to the next 16-beat or 8-beat boundary
  wire [CHUNK_WIDTH-1:0] chunk_room = request_steady ?
      CHUNK_STEADY - {2'b00, request_address[CHUNK_WIDTH-3:0]} :
      CHUNK_OPEN - {1'b0, request_address[CHUNK_WIDTH-2:0]};
  wire chunk_short = (request_left < {{(TF_DMA_LEN_WIDTH - CHUNK_WIDTH) {1'b0}}, chunk_room});
  wire [CHUNK_WIDTH-1:0] chunk_beats = chunk_short ? request_left[CHUNK_WIDTH-1:0] : chunk_room;
  wire request_credit = ({1'b0, request_credit_used} + {{(CREDIT_WIDTH + 1 - CHUNK_WIDTH) {1'b0}}, chunk_beats}) <=
      {1'b0, CREDIT};
  wire request_take = table_rd_req_valid && table_rd_req_ready;
  wire requests_done = !table_rd_req_valid && (request_left == {TF_DMA_LEN_WIDTH{1'b0}} || load_stop) &&
      (request_open == {OPEN_WIDTH{1'b0}});

  // sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state       <= STATE_IDLE;
      load_queue       <= {TF_QUEUE_WIDTH{1'b0}};
      load_address     <= {TF_AXI_ADDR_WIDTH{1'b0}};
      load_k           <= {TF_K_WIDTH{1'b0}};
      load_length      <= {ADDR_WIDTH{1'b0}};
      load_last_step   <= {ADDR_WIDTH{1'b0}};
      load_reuse       <= 1'b0;
      load_set         <= 1'b0;
      load_writing     <= 1'b0;
      load_invalidated <= 1'b0;
      load_dma_status  <= TF_STATUS_OK;
      load_aborted     <= 1'b0;
      load_ready_q     <= 1'b0;
      load_error_q     <= 1'b0;
      load_status_q    <= TF_STATUS_OK;
      load_set_q       <= 1'b0;
      tag_valid        <= {SETS{1'b0}};
    end else begin
      load_ready_q <= 1'b0;
      load_error_q <= 1'b0;
      tag_valid    <= tag_valid & ~tag_dropped;
      if (load_dropped) begin
        load_invalidated <= 1'b1;
      end
      if (load_state != STATE_IDLE && qm_abort_mask[load_queue]) begin
        load_aborted <= 1'b1;
      end
      if (beat_accept && table_rd_status == TF_DMA_STATUS_REGION &&
          load_dma_status == TF_STATUS_OK) begin
        load_dma_status <= TF_STATUS_WINDOW;
      end
      if (beat_accept && table_rd_status == TF_DMA_STATUS_BUS && load_dma_status == TF_STATUS_OK) begin
        load_dma_status <= TF_STATUS_BUS;
      end
      case (load_state)
        STATE_IDLE: begin
          if (table_load_valid) begin
            load_state     <= STATE_MATCH;
            load_queue     <= job_queue;
            load_address   <= {job_table_beat, 5'b00000};
            load_k         <= job_k;
            load_length    <= job_k[TF_K_WIDTH-1:3];
            load_last_step <= job_k[TF_K_WIDTH-1:3] - {{(ADDR_WIDTH - 1) {1'b0}}, 1'b1};
            load_reuse     <= job_reuse;
            load_aborted   <= 1'b0;
          end
        end
        STATE_MATCH: begin
          if (load_abort) begin
            load_state <= STATE_FINISH;
            load_dma_status <= TF_STATUS_OK;
            load_writing <= 1'b0;
          end else if (load_reuse && (|reuse_hit)) begin
            load_state <= STATE_FINISH;
            load_set <= reuse_hit[1];
            load_dma_status <= TF_STATUS_OK;
            load_writing <= 1'b0;
          end else if (target_found) begin
            load_state            <= STATE_STREAM;
            load_set              <= target_set;
            load_writing          <= 1'b1;
            load_invalidated      <= 1'b0;
            load_dma_status       <= TF_STATUS_OK;
            tag_valid[target_set] <= 1'b0;
          end
        end
        STATE_STREAM: begin
          if (requests_done && !beat_valid && pipeline_empty && !(|pi_pending) && inverse_empty) begin
            load_state <= STATE_SETTLE;
          end
        end
        STATE_SETTLE: begin
          load_state <= STATE_FINISH;
        end
        STATE_FINISH: begin
          load_state   <= STATE_IDLE;
          load_writing <= 1'b0;
          load_ready_q <= 1'b1;
          load_set_q   <= load_set;
          if (load_abort) begin
            load_error_q  <= 1'b1;
            load_status_q <= TF_STATUS_ABORTED;
          end else if (load_dma_status != TF_STATUS_OK) begin
            load_error_q  <= 1'b1;
            load_status_q <= load_dma_status;
          end else if (load_writing && (load_range_error || load_repeat_error)) begin
            load_error_q  <= 1'b1;
            load_status_q <= TF_STATUS_TABLE;
          end else begin
            load_status_q <= TF_STATUS_OK;
            if (load_writing && !load_invalidated && !load_dropped) begin
              tag_valid[load_set] <= 1'b1;
            end
          end
        end
        default: load_state <= STATE_IDLE;
      endcase
    end
  end

  // tag of a set, written when its load starts
  always @(posedge clk) begin
    if (load_state == STATE_MATCH && !load_abort && !(load_reuse && (|reuse_hit)) && target_found) begin
      tag_queue[target_set]   <= load_queue;
      tag_address[target_set] <= load_address;
      tag_k[target_set]       <= load_k;
    end
  end

  assign ilv_table_ready = load_ready_q;
  assign ilv_table_error = load_error_q;
  assign ilv_table_status = load_status_q;
  assign ilv_table_load_set = load_set_q;

  // read requests
  // A request that is not yet shown is withdrawn in the cycle the load stops.
  // Once shown, it stays until it is taken.
  assign table_rd_req_valid = (load_state == STATE_STREAM) &&
      (request_left != {TF_DMA_LEN_WIDTH{1'b0}}) && (request_shown || (!load_stop && request_credit));
  assign table_rd_req_queue = load_queue;
  assign table_rd_req_region = TF_DMA_REGION_WINDOW;
  assign table_rd_req_addr = {request_address, 5'b00000};
  assign table_rd_req_beats = {{(TF_DMA_LEN_WIDTH - CHUNK_WIDTH) {1'b0}}, chunk_beats};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_address     <= {BEAT_ADDR_WIDTH{1'b0}};
      request_left        <= {TF_DMA_LEN_WIDTH{1'b0}};
      request_credit_used <= {CREDIT_WIDTH{1'b0}};
      request_open        <= {OPEN_WIDTH{1'b0}};
      request_shown       <= 1'b0;
      request_steady      <= 1'b0;
    end else if (load_state == STATE_MATCH) begin
      request_address     <= load_address[TF_AXI_ADDR_WIDTH-1:5];
      request_left        <= {2'b00, load_k[TF_K_WIDTH-1:4]} + {11'd0, (load_k[3:0] != 4'd0)};
      request_credit_used <= {CREDIT_WIDTH{1'b0}};
      request_open        <= {OPEN_WIDTH{1'b0}};
      request_shown       <= 1'b0;
      request_steady      <= 1'b0;
    end else begin
      request_shown <= table_rd_req_valid && !table_rd_req_ready;

      // not under a shown request, whose length must hold
      if (beat_accept && !(table_rd_req_valid && !table_rd_req_ready)) begin
        request_steady <= 1'b1;
      end
      if (request_take) begin
        request_address <= request_address + {{(BEAT_ADDR_WIDTH - CHUNK_WIDTH) {1'b0}}, chunk_beats};
        request_left <= request_left - {{(TF_DMA_LEN_WIDTH - CHUNK_WIDTH) {1'b0}}, chunk_beats};
      end
      request_credit_used <= request_credit_used +
          (request_take ? {{(CREDIT_WIDTH - CHUNK_WIDTH) {1'b0}}, chunk_beats} : {CREDIT_WIDTH{1'b0}}) -
          {{(CREDIT_WIDTH - 1) {1'b0}}, beat_accept};
      request_open <= request_open + {{(OPEN_WIDTH - 1) {1'b0}}, request_take} -
          {{(OPEN_WIDTH - 1) {1'b0}}, beat_accept && table_rd_last};
    end
  end

  // beats, taken in two groups of eight entries
  // After a stop every beat is taken at once and dropped.
  assign advance = inverse_room;
  assign take = beat_valid && advance;
  assign table_rd_ready = (load_state == STATE_STREAM) &&
      (load_stop || !beat_valid || (take && beat_half));
  assign beat_accept = table_rd_valid && table_rd_ready;
  assign pipeline_empty = !(|entry_valid_s1) && !(|entry_valid_s2) && !(|entry_valid_s3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid       <= 1'b0;
      beat_half        <= 1'b0;
      entry_remaining  <= {TF_K_WIDTH{1'b0}};
      entry_bank       <= {BANK_WIDTH{1'b0}};
      entry_step       <= {ADDR_WIDTH{1'b0}};
      entry_valid_s1   <= {GROUP{1'b0}};
      entry_valid_s2   <= {GROUP{1'b0}};
      entry_valid_s3   <= {GROUP{1'b0}};
      load_range_error <= 1'b0;
    end else begin
      if (load_state == STATE_MATCH) begin
        entry_remaining  <= load_k;
        entry_bank       <= {BANK_WIDTH{1'b0}};
        entry_step       <= {ADDR_WIDTH{1'b0}};
        load_range_error <= 1'b0;
      end
      if (take) begin
        beat_half <= !beat_half;
        entry_remaining <= (entry_remaining > GROUP_COUNT) ? entry_remaining - GROUP_COUNT :
            {TF_K_WIDTH{1'b0}};
        entry_bank <= next_bank;
        entry_step <= next_step;
        if (|(group_valid & group_range)) begin
          load_range_error <= 1'b1;
        end
      end
      if (beat_accept) begin
        beat_valid <= (table_rd_status == TF_DMA_STATUS_OK) && !load_stop;
        beat_half  <= 1'b0;
      end else if ((take && beat_half) || load_stop) begin
        beat_valid <= 1'b0;
      end
      if (advance) begin
        entry_valid_s1 <= take ? (group_valid & ~group_range) : {GROUP{1'b0}};
        entry_valid_s2 <= entry_valid_s1;
        entry_valid_s3 <= entry_valid_s2;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_accept) begin
      beat_data <= table_rd_data;
    end
  end

  // group of eight, index as (bank, step) and value range check
  always @(*) begin
    for (entry = 0; entry <= GROUP; entry = entry + 1) begin
      step_sum  = {2'b00, entry_step} + entry[ADDR_WIDTH+1:0];
      step_bank = entry_bank;
      if (step_sum >= {1'b0, length_value}) begin
        step_sum  = step_sum - {1'b0, length_value};
        step_bank = step_bank + {{(BANK_WIDTH - 1) {1'b0}}, 1'b1};
      end
      if (step_sum >= {1'b0, length_value}) begin
        step_sum  = step_sum - {1'b0, length_value};
        step_bank = step_bank + {{(BANK_WIDTH - 1) {1'b0}}, 1'b1};
      end
      if (entry < GROUP) begin
        group_valid[entry] = (entry_remaining > entry[TF_K_WIDTH-1:0]);
        group_bank[entry*BANK_WIDTH+:BANK_WIDTH] = step_bank;
        group_step[entry*ADDR_WIDTH+:ADDR_WIDTH] = step_sum[ADDR_WIDTH-1:0];
        group_value[entry*VALUE_WIDTH+:VALUE_WIDTH] = {
          1'b0, beat_data[(beat_half*GROUP+entry)*ENTRY_WIDTH+:TF_K_WIDTH]
        };
        group_range[entry] =
            (beat_data[(beat_half*GROUP+entry)*ENTRY_WIDTH+:ENTRY_WIDTH] >= {2'b00, load_k});
      end else begin
        next_bank = step_bank;
        next_step = step_sum[ADDR_WIDTH-1:0];
      end
    end
  end

  // value split into (bank, address) by 4M and 2M, then M
  always @(posedge clk) begin
    if (advance) begin
      if (take) begin
        index_bank_s1 <= group_bank;
        index_step_s1 <= group_step;
        value_s1      <= group_value;
      end
      index_bank_s2 <= index_bank_s1;
      index_step_s2 <= index_step_s1;
      value_s2      <= split_value_next;
      bank_high_s2  <= split_high_next;
      index_bank_s3 <= index_bank_s2;
      index_step_s3 <= index_step_s2;
      position_s3   <= split_position_next;
    end
  end

  genvar split;
  generate
    for (split = 0; split < GROUP; split = split + 1) begin : g_split
      wire [VALUE_WIDTH-1:0] value = value_s1[split*VALUE_WIDTH+:VALUE_WIDTH];
      wire [VALUE_WIDTH-1:0] quad = {{(VALUE_WIDTH - ADDR_WIDTH - 2) {1'b0}}, load_length, 2'b00};
      wire [VALUE_WIDTH-1:0] twice = {{(VALUE_WIDTH - ADDR_WIDTH - 1) {1'b0}}, load_length, 1'b0};
      wire high = (value >= quad);
      wire [VALUE_WIDTH-1:0] rest = high ? value - quad : value;
      wire middle = (rest >= twice);
      wire [ADDR_WIDTH:0] low = value_s2[split*(ADDR_WIDTH+1)+:ADDR_WIDTH+1];
      wire last = (low >= length_value);
      wire [ADDR_WIDTH-1:0] address = last ? low[ADDR_WIDTH-1:0] - load_length : low[ADDR_WIDTH-1:0];

      // below 2M after both steps, so the top bits are zero
      /* verilator lint_off UNUSEDSIGNAL */
      wire [VALUE_WIDTH-1:0] below_quad = middle ? rest - twice : rest;
      /* verilator lint_on UNUSEDSIGNAL */

      assign split_value_next[split*(ADDR_WIDTH+1)+:ADDR_WIDTH+1] = below_quad[ADDR_WIDTH:0];
      assign split_high_next[split*2+:2] = {high, middle};
      assign split_position_next[split*POSITION_WIDTH+:POSITION_WIDTH] = {
        bank_high_s2[split*2+:2], last, address
      };
    end
  endgenerate

  // pushes into both networks
  genvar lane;
  generate
    for (lane = 0; lane < GROUP; lane = lane + 1) begin : g_lane
      wire [BANK_WIDTH-1:0] index_bank = index_bank_s3[lane*BANK_WIDTH+:BANK_WIDTH];
      wire [ADDR_WIDTH-1:0] index_step = index_step_s3[lane*ADDR_WIDTH+:ADDR_WIDTH];
      wire [POSITION_WIDTH-1:0] position = position_s3[lane*POSITION_WIDTH+:POSITION_WIDTH];

      assign net_push[lane] = entry_valid_s3[lane] && advance;
      assign inverse_bank[lane*BANK_WIDTH+:BANK_WIDTH] = position[POSITION_WIDTH-1:ADDR_WIDTH];
      assign inverse_data[lane*NET_WIDTH+:NET_WIDTH] = {
        position[ADDR_WIDTH-1:0], index_bank, index_step
      };
    end
  endgenerate

  tf_ilv_net #(
      .LANES     (GROUP),
      .BANKS     (BANKS),
      .BANK_WIDTH(BANK_WIDTH),
      .WIDTH     (NET_WIDTH),
      .DEPTH     (NET_DEPTH),
      .ROOM      (GROUP)
  ) u_inverse_net (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (net_push),
      .in_bank  (inverse_bank),
      .in_data  (inverse_data),
      .out_valid(inverse_out_valid),
      .out_data (inverse_out_data),
      .net_room (inverse_room),
      .net_empty(inverse_empty)
  );

  // repeats in the pi^-1 writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_repeat_error <= 1'b0;
    end else if (load_state == STATE_MATCH) begin
      load_repeat_error <= 1'b0;
    end else if (|bank_repeat) begin
      load_repeat_error <= 1'b1;
    end
  end

  // table banks
  // The even tables hold step (t + 1) / 2 of the pair and the odd ones t / 2,
  // with four slots of a pi word per parity.
  reg                  table_read_set_q;
  reg                  table_read_inverse_q;
  reg                  table_read_swap_q;
  reg [SLOT_WIDTH-2:0] table_read_even_slot_q;
  reg [SLOT_WIDTH-2:0] table_read_odd_slot_q;

  always @(posedge clk) begin
    if (table_read_enable) begin
      table_read_set_q <= table_read_set;
      table_read_inverse_q <= table_read_inverse;
      table_read_swap_q <= table_read_step[0];
      table_read_even_slot_q <= table_read_step[SLOT_WIDTH-1:1] +
          {{(SLOT_WIDTH - 2) {1'b0}}, table_read_step[0]};
      table_read_odd_slot_q <= table_read_step[SLOT_WIDTH-1:1];
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_WIDTH-1:0] BANK_INDEX = bank;
      wire [GROUP-1:0] entry_hit;

      for (lane = 0; lane < GROUP; lane = lane + 1) begin : g_hit
        assign entry_hit[lane] = net_push[lane] &&
            (index_bank_s3[lane*BANK_WIDTH+:BANK_WIDTH] == BANK_INDEX);
      end

      tf_ilv_table u_table (
          .clk                   (clk),
          .rst_n                 (rst_n),
          .load_start            (load_state == STATE_MATCH),
          .load_writing          (load_writing),
          .load_set              (load_set),
          .load_last_step        (load_last_step),
          .entry_hit             (entry_hit),
          .entry_step            (index_step_s3),
          .entry_position        (position_s3),
          .pi_pending            (pi_pending[bank]),
          .inverse_valid         (inverse_out_valid[bank]),
          .inverse_address       (inverse_out_data[bank*NET_WIDTH+POSITION_WIDTH+:ADDR_WIDTH]),
          .inverse_position      (inverse_out_data[bank*NET_WIDTH+:POSITION_WIDTH]),
          .inverse_repeat        (bank_repeat[bank]),
          .table_read_enable     (table_read_enable),
          .table_read_pair       (table_read_pair),
          .table_read_set        (table_read_set),
          .table_read_inverse    (table_read_inverse),
          .table_read_step       (table_read_step),
          .table_read_set_q      (table_read_set_q),
          .table_read_inverse_q  (table_read_inverse_q),
          .table_read_swap_q     (table_read_swap_q),
          .table_read_even_slot_q(table_read_even_slot_q),
          .table_read_odd_slot_q (table_read_odd_slot_q),
          .table_read_position   (table_read_position[bank*2*POSITION_WIDTH+:2*POSITION_WIDTH])
      );
    end
  endgenerate

endmodule
