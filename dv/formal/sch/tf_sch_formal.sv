// Formal harness of tf_sch at two queues and one engine. Queue heads, the
// engine slots, tf_rr, tf_qm's return slots and the end reports are free
// within their protocols.
module tf_sch_formal (
    input        clk,
    input [ 1:0] head_arrive,
    input [27:0] head_k,
    input [ 1:0] head_table,
    input [ 1:0] head_reuse,
    input [ 7:0] head_desc_iter,
    input [ 7:0] head_queue_iter,
    input [ 1:0] latency_in,
    input [15:0] weight_in,
    input [ 7:0] cap_in,
    input [15:0] quantum_in,
    input [ 7:0] cost_in,
    input [15:0] clamp_in,
    input [ 1:0] slot_release,
    input [ 1:0] slot_start,
    input        cmd_ready,
    input [ 1:0] return_free,
    input        end_offer,
    input        end_queue,
    input [ 3:0] end_entry,
    input [31:0] end_cycles_in,
    input [ 3:0] end_status_in,
    input        end_ready
);

  localparam QUEUES = 2;
  localparam ENGINES = 1;
  localparam JW = 744;
  localparam PROGRESS_CYCLES = 16;
  localparam integer DEFICIT_FLOOR = -(524287 + 16 * 65535);

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // Settings, fixed from the first cycle. Weights are 1 or 3 and the quantum
  // 64 or 256, so that one refill always reaches a positive deficit. Other
  // values only scale the refill, and keeping the product to four values
  // keeps the refill compares small enough for the solver. End reports of up
  // to 2^17 - 1 cycles already reach both ends of the correction clamp.
  reg [15:0] weight_r;
  reg [ 7:0] cap_r;
  reg [15:0] quantum_r;
  reg [ 7:0] cost_r;
  reg [15:0] clamp_r;
  reg [ 1:0] latency_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      weight_r  <= {6'd0, weight_in[8], 1'b1, 6'd0, weight_in[0], 1'b1};
      cap_r     <= cap_in;
      quantum_r <= quantum_in[0] ? 16'd256 : 16'd64;
      cost_r    <= cost_in;
      clamp_r   <= clamp_in;
      latency_r <= latency_in;
    end
  end

  // queue heads: a fetched job stays until popped, a returned job goes first
  reg  [ 1:0] head_valid;
  reg  [JW-1:0] head_word[0:1];
  reg  [ 1:0] return_valid;
  reg  [JW-1:0] return_word[0:1];
  reg  [ 3:0] head_entry[0:1];
  reg  [ 4:0] inflight[0:1];

  wire [ 1:0] pop;
  wire [ 1:0] visible = head_valid | return_valid;
  wire [2*JW-1:0] head_job = {
    return_valid[1] ? return_word[1] : head_word[1],
    return_valid[0] ? return_word[0] : head_word[0]
  };

  // engine 0 with two slots
  reg  [ 1:0] slot_busy;
  reg  [ 1:0] slot_started;
  wire [ 0:0] job_valid;
  wire        job_slot;
  wire [JW-1:0] job_word;
  wire [ 0:0] cancel_valid;
  wire        cancel_slot;
  wire [ 0:0] cancel_ready = slot_busy[cancel_slot] && !slot_started[cancel_slot];

  wire        cmd_valid;
  wire [JW-1:0] cmd_job;
  wire [ 1:0] cmd_engine;
  wire        cmd_slot;
  wire        cmd_cancel;
  wire        return_valid_out;
  wire [JW-1:0] return_job;
  wire        return_queue = return_job[4];
  wire        return_ready = return_free[return_queue] && !return_valid[return_queue];

  // end reports only for queues with jobs in flight
  wire        end_valid = end_offer && rst_n && inflight[end_queue] != 5'd0;
  wire        end_take = end_valid && end_ready;

  wire        invalidate_valid;
  wire [ 2:0] invalidate_queue;
  wire [39:0] invalidate_address;
  wire [13:0] invalidate_k;

  // only decode jobs arrive, and the encoder and demap job unit stay busy
  wire          enc_job_valid;
  wire [JW-1:0] enc_job_word;
  wire          dmp_job_valid;
  wire [JW-1:0] dmp_job_word;

  tf_sch #(
      .QUEUES   (QUEUES),
      .ENGINES  (ENGINES),
      .JOB_WIDTH(JW)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .qm_head_valid         (visible),
      .qm_head_job           (head_job),
      .sch_head_pop          (pop),
      .qm_weight             (weight_r),
      .qm_inflight_cap       (cap_r),
      .qm_latency_class      (latency_r),
      .qm_drr_quantum        (quantum_r),
      .qm_half_iteration_cost(cost_r),
      .qm_correction_clamp   (clamp_r),
      .eng_slot_busy         (slot_busy),
      .eng_slot_started      (slot_started),
      .sch_job_valid         (job_valid),
      .sch_job_slot          (job_slot),
      .sch_job_word          (job_word),
      .sch_cancel_valid      (cancel_valid),
      .sch_cancel_slot       (cancel_slot),
      .eng_cancel_ready      (cancel_ready),
      .cmd_valid             (cmd_valid),
      .cmd_ready             (cmd_ready),
      .cmd_job               (cmd_job),
      .cmd_engine            (cmd_engine),
      .cmd_slot              (cmd_slot),
      .cmd_cancel            (cmd_cancel),
      .sch_enc_job_valid     (enc_job_valid),
      .enc_job_ready         (1'b0),
      .sch_enc_job_word      (enc_job_word),
      .enc_unit_busy         (1'b1),
      .sch_dmp_job_valid     (dmp_job_valid),
      .dmp_job_ready         (1'b0),
      .sch_dmp_job_word      (dmp_job_word),
      .dmp_unit_busy         (1'b1),
      .sch_return_valid      (return_valid_out),
      .sch_return_ready      (return_ready),
      .sch_return_job        (return_job),
      .end_valid             (end_valid),
      .end_ready             (end_ready),
      .end_handle            ({2'd0, end_queue, end_entry}),
      .end_status            (end_status_in),
      .end_cycles            ({15'd0, end_cycles_in[16:0]}),
      .sch_invalidate_valid  (invalidate_valid),
      .sch_invalidate_queue  (invalidate_queue),
      .sch_invalidate_address(invalidate_address),
      .sch_invalidate_k      (invalidate_k)
  );

  // environment state
  integer queue;
  reg [JW-1:0] arrival_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 2'b00;
      return_valid <= 2'b00;
      slot_busy <= 2'b00;
      slot_started <= 2'b00;
      for (queue = 0; queue < QUEUES; queue = queue + 1) begin
        head_entry[queue] <= 4'd0;
        inflight[queue] <= 5'd0;
      end
    end else begin
      for (queue = 0; queue < QUEUES; queue = queue + 1) begin
        if (pop[queue]) begin
          if (return_valid[queue]) return_valid[queue] <= 1'b0;
          else head_valid[queue] <= 1'b0;
        end else if (!head_valid[queue] && head_arrive[queue]) begin
          arrival_word = {JW{1'b0}};
          arrival_word[6:0] = {queue[2:0], head_entry[queue]};
          arrival_word[7+3] = head_table[queue];
          arrival_word[7+4] = head_reuse[queue];
          arrival_word[7+16+:4] = head_desc_iter[4*queue+:4];
          arrival_word[7+32+:14] = head_k[14*queue+:14];
          arrival_word[7+512+7+:4] = head_queue_iter[4*queue+:4];
          head_word[queue] <= arrival_word;
          head_valid[queue] <= 1'b1;
          head_entry[queue] <= head_entry[queue] + 4'd1;
        end
        if (return_valid_out && return_ready && return_queue == queue[0]) begin
          return_valid[queue] <= 1'b1;
          return_word[queue] <= return_job;
        end
        inflight[queue] <= inflight[queue] + {4'd0, pop[queue]} -
            {4'd0, return_valid_out && return_ready && return_queue == queue[0]} -
            {4'd0, end_take && end_queue == queue[0]};
      end

      // slots fill on dispatch, start and free at will, and empty on a cancel
      if (job_valid[0]) begin
        slot_busy[job_slot] <= 1'b1;
        slot_started[job_slot] <= 1'b0;
      end
      if (cancel_valid[0] && cancel_ready[0]) begin
        slot_busy[cancel_slot] <= 1'b0;
      end
      for (queue = 0; queue < 2; queue = queue + 1) begin
        if (slot_busy[queue] && !(job_valid[0] && job_slot == queue[0]) &&
            !(cancel_valid[0] && cancel_ready[0] && cancel_slot == queue[0])) begin
          if (slot_start[queue]) slot_started[queue] <= 1'b1;
          if (slot_release[queue]) begin
            slot_busy[queue] <= 1'b0;
            slot_started[queue] <= 1'b0;
          end
        end
      end
    end
  end

  // Progress from the ports: a queue with a head under its cap and a free
  // slot is popped within PROGRESS_CYCLES cycles, not counting cycles in
  // which tf_rr holds a command back. The pops not yet handed to the engine
  // are counted against the free slots.
  reg  [1:0] pending;
  wire       eligible0 = visible[0] && inflight[0] < {1'b0, cap_r[3:0] == 4'd0 ? 4'd1 : cap_r[3:0]};
  wire       eligible1 = visible[1] && inflight[1] < {1'b0, cap_r[7:4] == 4'd0 ? 4'd1 : cap_r[7:4]};
  wire [1:0] free_slots = {1'b0, !slot_busy[0]} + {1'b0, !slot_busy[1]};
  wire       waiting = (eligible0 || eligible1) && (free_slots > pending);
  reg  [7:0] progress_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending <= 2'd0;
      progress_count <= 8'd0;
    end else begin
      pending <= pending + {1'b0, |pop} - {1'b0, job_valid[0]};
      if (|pop || !waiting) begin
        progress_count <= 8'd0;
      end else if (!(cmd_valid && !cmd_ready)) begin
        progress_count <= progress_count + 8'd1;
      end
    end
  end

  // Ownership. Every popped job is followed by its handle to its slot, and
  // a cancelled one back to its queue. Handles are unique here because the
  // entry counter of a queue does not wrap within the depth of the check.
  reg        delivery_open;
  reg  [6:0] delivery_handle;
  reg  [6:0] slot_handle[0:1];
  reg        return_open;
  reg  [6:0] return_handle;
  wire [6:0] pop_handle = pop[1] ? head_job[JW+:7] : head_job[6:0];
  wire       cancel_take = cancel_valid[0] && cancel_ready[0];
  wire       return_take = return_valid_out && return_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      delivery_open <= 1'b0;
      return_open <= 1'b0;
    end else begin
      if (|pop) begin
        delivery_open <= 1'b1;
        delivery_handle <= pop_handle;
      end else if (job_valid[0]) begin
        delivery_open <= 1'b0;
      end
      if (job_valid[0]) slot_handle[job_slot] <= job_word[6:0];
      if (cancel_take) begin
        return_open <= 1'b1;
        return_handle <= slot_handle[cancel_slot];
      end else if (return_take) begin
        return_open <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // a pop never overtakes a job still on its way to a slot
      assert (!(|pop) || !delivery_open);
      // the job dispatched is the job popped, into an empty slot, and it is
      // in no other slot
      if (job_valid[0]) begin
        assert (delivery_open && job_word[6:0] == delivery_handle);
        assert (!(slot_busy[!job_slot] && slot_handle[!job_slot] == job_word[6:0]));
      end
      // a cancelled job, and only that job, goes back to its queue
      assert (!cancel_take || !return_open);
      assert (!return_take || (return_open && return_job[6:0] == return_handle));
      assert (!(cmd_valid && cmd_cancel) || cmd_job[6:0] == slot_handle[cmd_slot]);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (progress_count < PROGRESS_CYCLES);
      assert ($signed(dut.sch_deficit_flat[23:0]) >= DEFICIT_FLOOR);
      assert ($signed(dut.sch_deficit_flat[47:24]) >= DEFICIT_FLOOR);
      assert (!(job_valid[0] && slot_busy[job_slot]));
      assert (!(pop[0] && pop[1]));
      assert (!enc_job_valid && !dmp_job_valid);
    end
  end

endmodule
