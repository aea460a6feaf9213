// Descriptor fetch for the eight queues over DMA client 0. Each queue has at
// most one fetch outstanding, sized in advance to fit the posted
// descriptors, the ring end, the completion ring space, the free job table
// entries and the free head FIFO slots, so returned data never waits on a
// full queue. Every descriptor that arrives gets a job table entry and is
// checked, then goes to its head FIFO or, if bad, to the completion writer.
module tf_qm_fetch (
    input clk,
    input rst_n,

    input [     7:0] qm_fetch_enable,
    input [     7:0] qm_pointer_clear,
    input [8*34-1:0] qm_desc_base,
    input [ 8*4-1:0] qm_desc_size,
    input [8*12-1:0] qm_desc_tail,
    input [ 8*4-1:0] qm_cpl_size,
    input [8*12-1:0] qm_cpl_head,
    input [8*12-1:0] cpl_tail,
    input [ 8*3-1:0] head_fifo_free,

    output         qm_rd_req_valid,
    input          dma_rd_req_ready,
    output [  2:0] qm_rd_req_queue,
    output         qm_rd_req_region,
    output [ 39:0] qm_rd_req_addr,
    output [ 11:0] qm_rd_req_beats,
    input          dma_rd_valid,
    output         qm_rd_ready,
    input  [255:0] dma_rd_data,
    input          dma_rd_last,
    input  [  1:0] dma_rd_status,

    input       free_a_valid,
    input [6:0] free_a_handle,
    input       free_b_valid,
    input [6:0] free_b_handle,

    output [8*12-1:0] fetch_desc_head,
    output [     7:0] fetch_active,
    output [ 8*4-1:0] fetch_jobs,
    output            fetch_error_valid,
    output [     2:0] fetch_error_queue,
    output [     1:0] fetch_error_cause,

    output        table_write_valid,
    output [ 6:0] table_write_handle,
    output [43:0] table_write_data,

    output         job_valid,
    output         job_bad,
    output [  6:0] job_handle,
    output [511:0] job_desc,
    input          bad_ready
);

  `include "tf_defs.vh"

  localparam [2:0] BURST_MAX = 3'd4;

  function [11:0] ring_mask;
    input [3:0] size;
    begin
      ring_mask = (size >= 4'd12) ? 12'hFFF : ((12'd1 << size) - 12'd1);
    end
  endfunction

  function [2:0] clamp_burst;
    input signed [14:0] value;
    begin
      if (value <= 15'sd0) begin
        clamp_burst = 3'd0;
      end else if (value >= 15'sd4) begin
        clamp_burst = BURST_MAX;
      end else begin
        clamp_burst = value[2:0];
      end
    end
  endfunction

  function [2:0] smaller;
    input [2:0] a;
    input [2:0] b;
    begin
      smaller = (a < b) ? a : b;
    end
  endfunction

  // job table occupancy
  reg  [ 15:0] qm_entry_used                                     [0:7];
  reg  [  4:0] qm_entry_count                                    [0:7];
  reg  [ 11:0] qm_head                                           [0:7];
  reg  [ 11:0] qm_done_head                                      [0:7];
  reg  [  7:0] qm_busy;

  // descriptor pipeline
  reg          qm_s1_valid;
  reg  [  6:0] qm_s1_handle;
  reg  [ 11:0] qm_s1_index;
  reg  [511:0] qm_s1_desc;
  reg          qm_s2_valid;
  reg          qm_s2_bad;
  reg  [  6:0] qm_s2_handle;
  reg  [511:0] qm_s2_desc;

  wire         qm_stall = qm_s2_valid && qm_s2_bad && !bad_ready;
  wire [  7:0] qm_pipe_queue;

  genvar q;
  generate
    for (q = 0; q < 8; q = q + 1) begin : g_pipe
      assign qm_pipe_queue[q] = (qm_s1_valid && qm_s1_handle[6:4] == q) ||
          (qm_s2_valid && qm_s2_handle[6:4] == q);
    end
  endgenerate

  // fetch sizing
  reg [7:0] qm_ready_reg;
  reg [2:0] qm_count_reg [0:7];

  generate
    for (q = 0; q < 8; q = q + 1) begin : g_size
      wire [11:0] qm_dmask = ring_mask(qm_desc_size[4*q+:4]);
      wire [11:0] qm_cmask = ring_mask(qm_cpl_size[4*q+:4]);
      wire [11:0] qm_avail = (qm_desc_tail[12*q+:12] - qm_head[q]) & qm_dmask;
      wire [12:0] qm_to_end = {1'b0, qm_dmask} + 13'd1 - {1'b0, qm_head[q]};
      wire [11:0] qm_cpl_used = (cpl_tail[12*q+:12] - qm_cpl_head[12*q+:12]) & qm_cmask;
      wire signed [14:0] qm_cpl_room = $signed(
          {3'b0, qm_cmask}
      ) - $signed(
          {3'b0, qm_cpl_used}
      ) - $signed(
          {10'b0, qm_entry_count[q]}
      );
      wire signed [14:0] qm_table_room = 15'sd15 - $signed({10'b0, qm_entry_count[q]});
      wire [2:0] qm_ring_count = smaller(
          clamp_burst($signed({3'b0, qm_avail})), clamp_burst($signed({2'b0, qm_to_end}))
      );
      wire [2:0] qm_room_count = smaller(clamp_burst(qm_cpl_room), clamp_burst(qm_table_room));
      wire [2:0] qm_count = smaller(smaller(qm_ring_count, qm_room_count), head_fifo_free[3*q+:3]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          qm_ready_reg[q] <= 1'b0;
          qm_count_reg[q] <= 3'd0;
        end else begin
          qm_ready_reg[q] <= !qm_busy[q] && !qm_pipe_queue[q] && !qm_pointer_clear[q] &&
              (qm_count != 3'd0);
          qm_count_reg[q] <= qm_count;
        end
      end
    end
  endgenerate

  // round-robin choice among ready queues
  wire [7:0] qm_request = qm_ready_reg & qm_fetch_enable & ~qm_busy & ~qm_pipe_queue;
  reg  [2:0] qm_last_grant;
  reg  [2:0] qm_pick;
  reg        qm_pick_valid;

  always @(*) begin : p_pick
    integer offset;
    reg [2:0] position;
    qm_pick = 3'd0;
    qm_pick_valid = 1'b0;
    for (offset = 8; offset >= 1; offset = offset - 1) begin
      position = qm_last_grant + offset[2:0];
      if (qm_request[position]) begin
        qm_pick = position;
        qm_pick_valid = 1'b1;
      end
    end
  end

  // request register
  reg         qm_req_valid;
  reg  [ 2:0] qm_req_queue;
  reg  [39:0] qm_req_addr;
  reg  [11:0] qm_req_beats;
  wire        qm_req_take = qm_req_valid && dma_rd_req_ready;
  wire        qm_req_load = qm_pick_valid && (!qm_req_valid || qm_req_take);
  wire [ 2:0] qm_load_count = qm_count_reg[qm_pick];
  wire [33:0] qm_load_base = qm_desc_base[34*qm_pick+:34];
  wire [11:0] qm_load_start = qm_head[qm_pick];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_req_valid  <= 1'b0;
      qm_req_queue  <= 3'd0;
      qm_req_addr   <= 40'd0;
      qm_req_beats  <= 12'd0;
      qm_last_grant <= 3'd7;
    end else begin
      if (qm_req_load) begin
        qm_req_valid  <= 1'b1;
        qm_req_queue  <= qm_pick;
        qm_req_addr   <= {qm_load_base + {22'd0, qm_load_start}, 6'd0};
        qm_req_beats  <= {8'd0, qm_load_count, 1'b0};
        qm_last_grant <= qm_pick;
      end else if (qm_req_take) begin
        qm_req_valid <= 1'b0;
      end
    end
  end

  assign qm_rd_req_valid  = qm_req_valid;
  assign qm_rd_req_queue  = qm_req_queue;
  assign qm_rd_req_region = TF_DMA_REGION_WINDOW;
  assign qm_rd_req_addr   = qm_req_addr;
  assign qm_rd_req_beats  = qm_req_beats;

  // outstanding fetches in issue order
  wire        qm_record_valid;
  wire [14:0] qm_record;
  wire        qm_record_pop;

  // One fetch per queue leaves at most eight records, so the FIFO never fills.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        qm_record_ready;
  wire [ 3:0] qm_record_count;
  /* verilator lint_on UNUSEDSIGNAL */

  tf_fifo #(
      .WIDTH(15),
      .DEPTH(8)
  ) u_record_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (qm_req_load),
      .in_ready (qm_record_ready),
      .in_data  ({qm_pick, qm_load_start}),
      .out_valid(qm_record_valid),
      .out_ready(qm_record_pop),
      .out_data (qm_record),
      .count    (qm_record_count)
  );

  wire [  2:0] qm_rec_queue = qm_record[14:12];
  wire [ 11:0] qm_rec_start = qm_record[11:0];
  wire [ 11:0] qm_rec_mask = ring_mask(qm_desc_size[4*qm_rec_queue+:4]);

  // returned beats
  reg  [  3:0] qm_beat;
  reg          qm_failed;
  reg  [255:0] qm_low_half;

  wire         qm_beat_take = dma_rd_valid && qm_rd_ready;
  wire [  2:0] qm_beat_desc = qm_beat[3:1];
  wire [ 11:0] qm_beat_index = (qm_rec_start + {9'd0, qm_beat_desc}) & qm_rec_mask;
  wire         qm_region = (dma_rd_status == TF_DMA_STATUS_REGION);
  wire         qm_bus = (dma_rd_status == TF_DMA_STATUS_BUS);
  wire         qm_beat_error = qm_beat_take && !qm_failed && (qm_region || qm_bus);
  wire         qm_launch = qm_beat_take && !qm_failed && !qm_region && !qm_bus && qm_beat[0];

  assign qm_rd_ready   = qm_record_valid && !qm_stall;
  assign qm_record_pop = qm_beat_take && dma_rd_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_beat   <= 4'd0;
      qm_failed <= 1'b0;
    end else if (qm_beat_take) begin
      if (dma_rd_last) begin
        qm_beat   <= 4'd0;
        qm_failed <= 1'b0;
      end else begin
        qm_beat <= qm_beat + 4'd1;
        if (qm_beat_error) begin
          qm_failed <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (qm_beat_take && !qm_beat[0]) begin
      qm_low_half <= dma_rd_data;
    end
  end

  assign fetch_error_valid = qm_beat_error;
  assign fetch_error_queue = qm_rec_queue;
  assign fetch_error_cause = qm_region ? TF_QERR_DESC_RING : TF_QERR_BUS;

  // free job table entry
  wire [15:0] qm_rec_used = qm_entry_used[qm_rec_queue];
  reg  [ 3:0] qm_free_entry;

  always @(*) begin : p_free_entry
    integer entry;
    qm_free_entry = 4'd0;
    for (entry = 15; entry >= 0; entry = entry - 1) begin
      if (!qm_rec_used[entry]) begin
        qm_free_entry = entry[3:0];
      end
    end
  end

  // per-queue state
  generate
    for (q = 0; q < 8; q = q + 1) begin : g_queue
      wire [11:0] qm_queue_mask = ring_mask(qm_desc_size[4*q+:4]);
      wire qm_alloc = qm_launch && (qm_rec_queue == q);
      wire qm_free_a = free_a_valid && (free_a_handle[6:4] == q);
      wire qm_free_b = free_b_valid && (free_b_handle[6:4] == q);
      wire [15:0] qm_set_mask = qm_alloc ? (16'd1 << qm_free_entry) : 16'd0;
      wire [15:0] qm_clear_mask = (qm_free_a ? (16'd1 << free_a_handle[3:0]) : 16'd0) |
          (qm_free_b ? (16'd1 << free_b_handle[3:0]) : 16'd0);
      wire [4:0] qm_count_next = qm_entry_count[q] + {4'd0, qm_alloc} - {4'd0, qm_free_a} -
          {4'd0, qm_free_b};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          qm_entry_used[q]  <= 16'd0;
          qm_entry_count[q] <= 5'd0;
          qm_head[q]        <= 12'd0;
          qm_done_head[q]   <= 12'd0;
          qm_busy[q]        <= 1'b0;
        end else begin
          qm_entry_used[q]  <= (qm_entry_used[q] & ~qm_clear_mask) | qm_set_mask;
          qm_entry_count[q] <= qm_count_next;

          if (qm_req_load && qm_pick == q) begin
            qm_busy[q] <= 1'b1;
            qm_head[q] <= (qm_load_start + {9'd0, qm_load_count}) & qm_queue_mask;
          end else if (qm_record_pop && qm_rec_queue == q) begin
            qm_busy[q] <= 1'b0;
          end

          // undelivered descriptors return
          if (qm_beat_error && qm_rec_queue == q) begin
            qm_head[q] <= qm_beat_index;
          end else if (qm_pointer_clear[q]) begin
            qm_head[q] <= 12'd0;
          end

          // DESC_HEAD passes a descriptor only once its data is in, so
          // software never rewrites an entry that is still being read.
          if (qm_alloc) begin
            qm_done_head[q] <= (qm_beat_index + 12'd1) & qm_queue_mask;
          end else if (qm_pointer_clear[q]) begin
            qm_done_head[q] <= 12'd0;
          end
        end
      end

      assign fetch_desc_head[12*q+:12] = qm_done_head[q];
      assign fetch_jobs[4*q+:4] = qm_entry_count[q][3:0];
      assign fetch_active[q] = qm_busy[q] || (qm_entry_count[q] != 5'd0) || qm_pipe_queue[q];
    end
  endgenerate

  // check pipeline
  wire qm_s1_move = qm_s1_valid && !qm_stall;
  wire qm_s1_bad;

  tf_qm_check u_check (
      .desc(qm_s1_desc),
      .bad (qm_s1_bad)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_s1_valid  <= 1'b0;
      qm_s1_handle <= 7'd0;
      qm_s1_index  <= 12'd0;
      qm_s2_valid  <= 1'b0;
      qm_s2_bad    <= 1'b0;
      qm_s2_handle <= 7'd0;
    end else begin
      if (!qm_stall) begin
        qm_s1_valid <= qm_launch;
        qm_s2_valid <= qm_s1_valid;
      end
      if (qm_launch) begin
        qm_s1_handle <= {qm_rec_queue, qm_free_entry};
        qm_s1_index  <= qm_beat_index;
      end
      if (qm_s1_move) begin
        qm_s2_bad    <= qm_s1_bad;
        qm_s2_handle <= qm_s1_handle;
      end
    end
  end

  always @(posedge clk) begin
    if (qm_launch) begin
      qm_s1_desc <= {dma_rd_data, qm_low_half};
    end
    if (qm_s1_move) begin
      qm_s2_desc <= qm_s1_desc;
    end
  end

  assign table_write_valid  = qm_s1_move;
  assign table_write_handle = qm_s1_handle;
  assign table_write_data   = {qm_s1_desc[32*TF_DW_TAG+:32], qm_s1_index};

  assign job_valid          = qm_s2_valid;
  assign job_bad            = qm_s2_bad;
  assign job_handle         = qm_s2_handle;
  assign job_desc           = qm_s2_desc;

endmodule
