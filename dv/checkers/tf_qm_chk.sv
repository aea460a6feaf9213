// Handshake and bookkeeping rules for tf_qm
module tf_qm_chk #(
    parameter JOB_WIDTH = 744
) (
    input clk,
    input rst_n,
    input unit_rst_n,

    // AXI4-Lite slave
    input        s_axil_awvalid,
    input        s_axil_awready,
    input [15:0] s_axil_awaddr,
    input        s_axil_wvalid,
    input        s_axil_wready,
    input [31:0] s_axil_wdata,
    input [ 3:0] s_axil_wstrb,
    input        s_axil_bvalid,
    input        s_axil_bready,
    input [ 1:0] s_axil_bresp,
    input        s_axil_arvalid,
    input        s_axil_arready,
    input [15:0] s_axil_araddr,
    input        s_axil_rvalid,
    input        s_axil_rready,
    input [31:0] s_axil_rdata,
    input [ 1:0] s_axil_rresp,

    // DMA client 0
    input         qm_rd_req_valid,
    input         dma_rd_req_ready,
    input [  2:0] qm_rd_req_queue,
    input         qm_rd_req_region,
    input [ 39:0] qm_rd_req_addr,
    input [ 11:0] qm_rd_req_beats,
    input         dma_rd_valid,
    input         qm_rd_ready,
    input         dma_rd_last,
    input         qm_wr_req_valid,
    input         dma_wr_req_ready,
    input [  2:0] qm_wr_req_queue,
    input [ 39:0] qm_wr_req_addr,
    input [ 11:0] qm_wr_req_beats,
    input         qm_wr_valid,
    input         dma_wr_ready,
    input [255:0] qm_wr_data,
    input         qm_wr_last,
    input         dma_wr_resp_valid,
    input         qm_wr_resp_ready,
    input         qm_cpl_error_valid,
    input [  2:0] qm_cpl_error_queue,

    // job ports
    input [            7:0] qm_head_valid,
    input [8*JOB_WIDTH-1:0] qm_head_job,
    input [            7:0] sch_head_pop,
    input                   sch_return_valid,
    input                   sch_return_ready,
    input                   end_valid,
    input                   end_ready,
    input [            6:0] end_handle,
    input [            7:0] qm_abort_mask,

    // internal bookkeeping
    input        qm_table_write_valid,
    input [ 6:0] qm_table_write_handle,
    input        qm_free_a_valid,
    input [ 6:0] qm_free_a_handle,
    input        qm_free_b_valid,
    input [ 6:0] qm_free_b_handle,
    input [95:0] qm_cpl_tail,
    input [95:0] qm_cpl_head,
    input [31:0] qm_cpl_size,
    input [31:0] qm_in_flight,
    input [ 7:0] qm_pointer_clear,

    // soft reset sequencer
    input soft_busy,
    input regs_open,
    input axil_busy
);

  `include "tf_defs.vh"

  localparam HANDLE_WIDTH = 7;

  // AXI4-Lite responses held with a stable payload
  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("tf_qm B response dropped or changed before bready");

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("tf_qm R data dropped or changed before rready");

  // one write and one read in flight
  int writes_open;
  int reads_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open <= 0;
      reads_open  <= 0;
    end else begin
      writes_open <= writes_open + int'(s_axil_awvalid && s_axil_awready) -
          int'(s_axil_bvalid && s_axil_bready);
      reads_open <= reads_open + int'(s_axil_arvalid && s_axil_arready) -
          int'(s_axil_rvalid && s_axil_rready);
    end
  end

  a_write_window :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open >= 0 && writes_open <= 2)
  else $error("tf_qm has %0d write addresses open", writes_open);

  a_read_window :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open >= 0 && reads_open <= 1)
  else $error("tf_qm has %0d reads open", reads_open);

  a_no_ready_in_reset :
  assert property (@(posedge clk) !unit_rst_n |-> !s_axil_awready && !s_axil_wready &&
      !s_axil_arready)
  else $error("tf_qm slave ready while its registers are in reset");

  // Soft reset and the slave. A transfer is open from its first handshake until
  // its response is raised, and the slave raises it after the register access.
  logic bvalid_before;
  logic rvalid_before;
  logic unit_rst_n_before;
  int   addresses_open;
  int   data_open;
  int   reads_unanswered;
  wire  b_raised = s_axil_bvalid && !bvalid_before;
  wire  r_raised = s_axil_rvalid && !rvalid_before;
  wire  unit_reset_asserted = unit_rst_n_before && !unit_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_before     <= 1'b0;
      rvalid_before     <= 1'b0;
      unit_rst_n_before <= 1'b0;
      addresses_open    <= 0;
      data_open         <= 0;
      reads_unanswered  <= 0;
    end else begin
      bvalid_before <= s_axil_bvalid;
      rvalid_before <= s_axil_rvalid;
      unit_rst_n_before <= unit_rst_n;
      addresses_open <= addresses_open + int'(s_axil_awvalid && s_axil_awready) - int'(b_raised);
      data_open <= data_open + int'(s_axil_wvalid && s_axil_wready) - int'(b_raised);
      reads_unanswered <= reads_unanswered + int'(s_axil_arvalid && s_axil_arready) -
          int'(r_raised);
    end
  end

  a_slave_idle_at_unit_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      unit_reset_asserted |-> addresses_open == int'(b_raised) && data_open == int'(b_raised) &&
      reads_unanswered == int'(r_raised))
  else
    $error(
        "tf_qm unit reset asserted with transfers in progress: %0d AW, %0d W, %0d AR",
        addresses_open,
        data_open,
        reads_unanswered
    );

  a_busy_ends_as_units_leave_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(soft_busy) |-> $rose(unit_rst_n))
  else $error("tf_qm soft reset busy fell while unit_rst_n did not rise");

  // the slave closes during a soft reset while it still holds a transfer,
  // and while a new request waits at its closed port
  c_soft_close_transfer_held :
  cover property (@(posedge clk) disable iff (!rst_n) soft_busy && !regs_open && axil_busy);

  c_soft_close_request_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
      soft_busy && !regs_open && unit_rst_n &&
      ((s_axil_arvalid && !s_axil_arready) || (s_axil_awvalid && !s_axil_awready)));

  a_idle_as_units_leave_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(unit_rst_n) |-> !soft_busy)
  else $error("tf_qm soft reset still busy in the first cycle out of the unit reset");

  // STATUS reads busy from the B handshake of the soft reset write until the
  // units leave reset. A write is tagged with the number of unit resets so far,
  // so a CTRL write answered after its reset arms nothing.
  localparam [1:0] SOFT_OFF = 2'd0;
  localparam [1:0] SOFT_ANSWERED = 2'd1;
  localparam [1:0] SOFT_IN_RESET = 2'd2;

  typedef struct {
    bit starts_reset;
    int resets;
  } write_t;

  write_t       writes          [$];
  logic   [1:0] soft_phase;
  int           unit_resets;
  bit           have_address;
  bit           have_data;
  bit           address_ctrl;
  bit           data_soft;
  bit           status_checked;
  bit           status_expected;
  logic   [1:0] soft_phase_now;
  bit           soft_pending;

  always_comb begin
    soft_phase_now = soft_phase;
    if (soft_phase == SOFT_IN_RESET && unit_rst_n) soft_phase_now = SOFT_OFF;
    soft_pending = 0;
    foreach (writes[i])
    if (writes[i].starts_reset && writes[i].resets == unit_resets) soft_pending = 1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes.delete();
      soft_phase      <= SOFT_OFF;
      unit_resets     <= 0;
      have_address    <= 0;
      have_data       <= 0;
      status_checked  <= 0;
      status_expected <= 0;
    end else begin
      bit address_now;
      bit data_now;
      bit ctrl_now;
      bit soft_now;
      logic [1:0] phase_next;

      // writes by their two halves
      address_now = have_address;
      data_now = have_data;
      ctrl_now = address_ctrl;
      soft_now = data_soft;
      if (s_axil_awvalid && s_axil_awready) begin
        address_now = 1;
        ctrl_now = s_axil_awaddr[15:12] == 4'd0 && {s_axil_awaddr[11:2], 2'b00} == TF_REG_CTRL;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        data_now = 1;
        soft_now = s_axil_wstrb[0] && s_axil_wdata[0];
      end
      if (address_now && data_now) begin
        writes.push_back('{starts_reset: ctrl_now && soft_now, resets: unit_resets});
        address_now = 0;
        data_now = 0;
      end
      have_address <= address_now;
      have_data <= data_now;
      address_ctrl <= ctrl_now;
      data_soft <= soft_now;

      // phase of the soft reset
      phase_next = soft_phase_now;
      if (s_axil_bvalid && s_axil_bready && writes.size() != 0) begin
        write_t answered;
        answered = writes.pop_front();
        if (answered.starts_reset && answered.resets == unit_resets && s_axil_bresp == TF_AXI_RESP_OKAY &&
            phase_next == SOFT_OFF)
          phase_next = SOFT_ANSWERED;
      end
      if (unit_reset_asserted) begin
        unit_resets <= unit_resets + 1;
        if (phase_next == SOFT_ANSWERED) phase_next = SOFT_IN_RESET;
      end
      soft_phase <= phase_next;

      // expected busy bit of a STATUS read, from its AR handshake
      if (s_axil_arvalid && s_axil_arready) begin
        status_checked <= s_axil_araddr[15:12] == 4'd0 &&
            {s_axil_araddr[11:2], 2'b00} == TF_REG_STATUS &&
            (soft_phase_now != SOFT_OFF || !soft_pending);
        status_expected <= soft_phase_now != SOFT_OFF;
      end
    end
  end

  a_status_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && s_axil_rready && status_checked |-> s_axil_rdata[0] == status_expected)
  else
    $error(
        "tf_qm STATUS read busy = %0d during or after a soft reset, expected %0d",
        s_axil_rdata[0],
        status_expected
    );

  // DMA client 0 requests and data held with a stable payload
  a_rd_req_held :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      qm_rd_req_valid && !dma_rd_req_ready |=> qm_rd_req_valid &&
      $stable(
      {qm_rd_req_queue, qm_rd_req_region, qm_rd_req_addr, qm_rd_req_beats}
  ))
  else $error("tf_qm fetch request dropped or changed before ready");

  a_rd_req_shape :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      qm_rd_req_valid |-> qm_rd_req_addr[5:0] == 6'd0 && qm_rd_req_beats != 12'd0 &&
      qm_rd_req_beats[0] == 1'b0 && qm_rd_req_beats <= 12'd32)
  else $error("tf_qm fetch request of %0d beats at %h", qm_rd_req_beats, qm_rd_req_addr);

  // held until taken, unless an error response of its queue drops the record
  a_wr_req_held :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      qm_wr_req_valid && !dma_wr_req_ready &&
      !(qm_cpl_error_valid && qm_cpl_error_queue == qm_wr_req_queue) |=> qm_wr_req_valid &&
      $stable(
      {qm_wr_req_queue, qm_wr_req_addr, qm_wr_req_beats}
  ))
  else $error("tf_qm completion request dropped or changed before ready");

  a_wr_req_shape :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      qm_wr_req_valid |-> qm_wr_req_addr[4:0] == 5'd0 && qm_wr_req_beats == 12'd1)
  else $error("tf_qm completion request of %0d beats at %h", qm_wr_req_beats, qm_wr_req_addr);

  a_wr_data_held :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      qm_wr_valid && !dma_wr_ready |=> qm_wr_valid && $stable(
      qm_wr_data
  ) && $stable(
      qm_wr_last
  ))
  else $error("tf_qm completion beat dropped or changed before ready");

  a_wr_data_last :
  assert property (@(posedge clk) disable iff (!unit_rst_n) qm_wr_valid |-> qm_wr_last)
  else $error("tf_qm completion beat without wr_last");

  a_wr_resp_ready :
  assert property (@(posedge clk) disable iff (!unit_rst_n) qm_wr_resp_ready)
  else $error("tf_qm not ready for a write response");

  int data_beats_open;
  int responses_open;

  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      responses_open <= 0;
    end else begin
      responses_open <= responses_open + int'(qm_wr_req_valid && dma_wr_req_ready) -
          int'(dma_wr_resp_valid && qm_wr_resp_ready);
    end
  end

  a_response_expected :
  assert property (@(posedge clk) disable iff (!unit_rst_n) responses_open >= 0)
  else $error("tf_qm took a write response it did not ask for");

  // job ports
  genvar q;
  generate
    for (q = 0; q < 8; q = q + 1) begin : g_queue
      wire [HANDLE_WIDTH+512-1:0] head_fixed = qm_head_job[JOB_WIDTH*q+:HANDLE_WIDTH+512];

      a_head_held :
      assert property (@(posedge clk) disable iff (!unit_rst_n)
          qm_head_valid[q] && !sch_head_pop[q] && !qm_abort_mask[q] |=>
          qm_head_valid[q] || qm_abort_mask[q])
      else $error("tf_qm head of queue %0d withdrawn", q);

      // previous head kept by hand, $stable on this wide slice misfires
      logic [HANDLE_WIDTH+512-1:0] head_before;
      logic                        head_waiting;

      always @(posedge clk) begin
        head_before  <= head_fixed;
        head_waiting <= qm_head_valid[q] && !sch_head_pop[q] && !sch_return_valid;
      end

      a_head_stable :
      assert property (@(posedge clk) disable iff (!unit_rst_n)
          head_waiting && qm_head_valid[q] |-> head_fixed == head_before)
      else
        $error(
            "tf_qm head job of queue %0d changed before its pop (%h to %h)",
            q,
            head_before[39:0],
            head_fixed[39:0]
        );

      a_head_queue :
      assert property (@(posedge clk) disable iff (!unit_rst_n)
          qm_head_valid[q] |-> head_fixed[6:4] == q)
      else $error("tf_qm head of queue %0d carries another queue's handle", q);

      a_abort_hides_head :
      assert property (@(posedge clk) disable iff (!unit_rst_n)
          qm_abort_mask[q] |-> !qm_head_valid[q])
      else $error("tf_qm offers a job of aborting queue %0d", q);

      a_pop_only_valid :
      assert property (@(posedge clk) disable iff (!unit_rst_n)
          sch_head_pop[q] |-> qm_head_valid[q])
      else $error("scheduler popped the empty head of queue %0d", q);

      a_in_flight_bound :
      assert property (@(posedge clk) disable iff (!unit_rst_n) qm_in_flight[4*q+:4] <= 4'd15)
      else $error("tf_qm queue %0d has %0d jobs in flight", q, qm_in_flight[4*q+:4]);
    end
  endgenerate

  a_return_held :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      sch_return_valid && !sch_return_ready |=> sch_return_valid)
  else $error("scheduler dropped a returned job before ready");

  a_end_held :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      end_valid && !end_ready |=> end_valid && $stable(
      end_handle
  ))
  else $error("end report dropped or changed before ready");

  // job table, every handle allocated once and freed once
  bit [127:0] handle_used;
  int         jobs_open   [8];

  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      handle_used <= '0;
      for (int queue = 0; queue < 8; queue++) jobs_open[queue] <= 0;
    end else begin
      if (qm_table_write_valid) begin
        assert (!handle_used[qm_table_write_handle])
        else $error("tf_qm allocated busy handle %0d", qm_table_write_handle);
        handle_used[qm_table_write_handle] <= 1'b1;
      end
      if (qm_free_a_valid) begin
        assert (handle_used[qm_free_a_handle])
        else $error("tf_qm dropped free handle %0d", qm_free_a_handle);
        handle_used[qm_free_a_handle] <= 1'b0;
      end
      if (qm_free_b_valid) begin
        assert (handle_used[qm_free_b_handle])
        else $error("tf_qm completed free handle %0d", qm_free_b_handle);
        handle_used[qm_free_b_handle] <= 1'b0;
      end
      if (end_valid && end_ready) begin
        assert (handle_used[end_handle])
        else $error("end report for free handle %0d", end_handle);
      end
      for (int queue = 0; queue < 8; queue++) begin
        jobs_open[queue] <= jobs_open[queue] +
            int'(qm_table_write_valid && qm_table_write_handle[6:4] == queue) -
            int'(qm_free_a_valid && qm_free_a_handle[6:4] == queue) -
            int'(qm_free_b_valid && qm_free_b_handle[6:4] == queue);
      end
    end
  end

  // completion ring never overflows: records written plus jobs open fit
  generate
    for (q = 0; q < 8; q = q + 1) begin : g_ring
      wire [ 3:0] size = qm_cpl_size[4*q+:4];
      wire [11:0] mask = (size >= 4'd12) ? 12'hFFF : ((12'd1 << size) - 12'd1);
      wire [11:0] used = (qm_cpl_tail[12*q+:12] - qm_cpl_head[12*q+:12]) & mask;

      a_ring_room :
      assert property (@(posedge clk) disable iff (!unit_rst_n)
          jobs_open[q] > 0 && !qm_pointer_clear[q] |-> int'(used) + jobs_open[q] <= int'(mask))
      else
        $error(
            "tf_qm queue %0d holds %0d jobs with %0d records unread in a ring of %0d",
            q,
            jobs_open[q],
            used,
            int'(mask) + 1
        );
    end
  endgenerate

  // queues of the descriptor reads in flight, in order, for the reset cover
  logic [2:0] fetch_queues [$];
  logic [7:0] fetching;
  logic [7:0] abort_before;

  always_comb begin
    fetching = 8'd0;
    foreach (fetch_queues[i]) fetching[fetch_queues[i]] = 1'b1;
  end

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      fetch_queues.delete();
      abort_before <= 8'd0;
    end else begin
      abort_before <= qm_abort_mask;
      if (dma_rd_valid && qm_rd_ready && dma_rd_last && fetch_queues.size() > 0)
        void'(fetch_queues.pop_front());
      if (qm_rd_req_valid && dma_rd_req_ready) fetch_queues.push_back(qm_rd_req_queue);
    end
  end

  c_queue_reset_in_fetch :
  cover property (@(posedge clk) disable iff (!unit_rst_n)
      |(fetching & qm_abort_mask & ~abort_before));

  a_reads_flow :
  assert property (@(posedge clk) disable iff (!unit_rst_n) dma_rd_valid |-> ##[0:4096] qm_rd_ready)
  else $error("tf_qm held its fetch data for 4096 cycles");

endmodule

bind tf_qm tf_qm_chk #(
    .JOB_WIDTH(JOB_WIDTH)
) u_tf_qm_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .unit_rst_n           (unit_rst_n),
    .s_axil_awvalid       (s_axil_awvalid),
    .s_axil_awready       (s_axil_awready),
    .s_axil_awaddr        (s_axil_awaddr),
    .s_axil_wvalid        (s_axil_wvalid),
    .s_axil_wready        (s_axil_wready),
    .s_axil_wdata         (s_axil_wdata),
    .s_axil_wstrb         (s_axil_wstrb),
    .s_axil_bvalid        (s_axil_bvalid),
    .s_axil_bready        (s_axil_bready),
    .s_axil_bresp         (s_axil_bresp),
    .s_axil_arvalid       (s_axil_arvalid),
    .s_axil_arready       (s_axil_arready),
    .s_axil_araddr        (s_axil_araddr),
    .s_axil_rvalid        (s_axil_rvalid),
    .s_axil_rready        (s_axil_rready),
    .s_axil_rdata         (s_axil_rdata),
    .s_axil_rresp         (s_axil_rresp),
    .qm_rd_req_valid      (qm_rd_req_valid),
    .dma_rd_req_ready     (dma_rd_req_ready),
    .qm_rd_req_queue      (qm_rd_req_queue),
    .qm_rd_req_region     (qm_rd_req_region),
    .qm_rd_req_addr       (qm_rd_req_addr),
    .qm_rd_req_beats      (qm_rd_req_beats),
    .dma_rd_valid         (dma_rd_valid),
    .qm_rd_ready          (qm_rd_ready),
    .dma_rd_last          (dma_rd_last),
    .qm_wr_req_valid      (qm_wr_req_valid),
    .dma_wr_req_ready     (dma_wr_req_ready),
    .qm_wr_req_queue      (qm_wr_req_queue),
    .qm_wr_req_addr       (qm_wr_req_addr),
    .qm_wr_req_beats      (qm_wr_req_beats),
    .qm_wr_valid          (qm_wr_valid),
    .dma_wr_ready         (dma_wr_ready),
    .qm_wr_data           (qm_wr_data),
    .qm_wr_last           (qm_wr_last),
    .dma_wr_resp_valid    (dma_wr_resp_valid),
    .qm_wr_resp_ready     (qm_wr_resp_ready),
    .qm_cpl_error_valid   (qm_cpl_error_valid),
    .qm_cpl_error_queue   (qm_cpl_error_queue),
    .qm_head_valid        (qm_head_valid),
    .qm_head_job          (qm_head_job),
    .sch_head_pop         (sch_head_pop),
    .sch_return_valid     (sch_return_valid),
    .sch_return_ready     (sch_return_ready),
    .end_valid            (end_valid),
    .end_ready            (end_ready),
    .end_handle           (end_handle),
    .qm_abort_mask        (qm_abort_mask),
    .qm_table_write_valid (qm_table_write_valid),
    .qm_table_write_handle(qm_table_write_handle),
    .qm_free_a_valid      (qm_free_a_valid),
    .qm_free_a_handle     (qm_free_a_handle),
    .qm_free_b_valid      (qm_free_b_valid),
    .qm_free_b_handle     (qm_free_b_handle),
    .qm_cpl_tail          (qm_cpl_tail),
    .qm_cpl_head          (qm_cpl_head),
    .qm_cpl_size          (qm_cpl_size),
    .qm_in_flight         (qm_in_flight),
    .qm_pointer_clear     (qm_pointer_clear),
    .soft_busy            (u_regs.qm_soft_busy),
    .regs_open            (u_regs.regs_open),
    .axil_busy            (u_regs.axil_busy)
);

module tf_qm_queue_chk (
    input clk,
    input unit_rst_n,
    input soft_abort,
    input qm_enable_rise,
    input qm_enable,
    input qm_drain_finish
);

  // also in the cycle that a drain finishes
  a_enable_write_applied :
  assert property (@(posedge clk) disable iff (!unit_rst_n) qm_enable_rise && !soft_abort |=> qm_enable)
  else $error("tf_qm_queue dropped a QCTRL enable write");

  c_enable_write_at_drain_finish :
  cover property (@(posedge clk) disable iff (!unit_rst_n) qm_enable_rise && qm_drain_finish);

endmodule

bind tf_qm_queue tf_qm_queue_chk u_tf_qm_queue_chk (
    .clk           (clk),
    .unit_rst_n    (unit_rst_n),
    .soft_abort    (soft_abort),
    .qm_enable_rise (qm_enable_rise),
    .qm_enable      (qm_enable),
    .qm_drain_finish(qm_drain_finish)
);

// QCTRL enable applied in the cycle that a drain of the queue finishes, seen
// at the ports of tf_top. A write is applied in the cycle after the later of
// its AW and W handshakes, or after the B handshake of the previous write, and
// irq follows IRQ_STATUS & IRQ_ENABLE one cycle later. With IRQ_ENABLE at
// 3'b100, irq low one cycle after the write and high the cycle after that
// means that IRQ_STATUS bit 2 was set in the write's own cycle.
package tf_qm_drain_cover_pkg;
  longint enable_at_drain_end;
endpackage

module tf_qm_drain_chk (
    input clk,
    input rst_n,

    input        s_axil_awvalid,
    input        s_axil_awready,
    input [15:0] s_axil_awaddr,
    input        s_axil_wvalid,
    input        s_axil_wready,
    input [31:0] s_axil_wdata,
    input [ 3:0] s_axil_wstrb,
    input        s_axil_bvalid,
    input        s_axil_bready,
    input [ 1:0] s_axil_bresp,
    input [ 7:0] irq
);

  `include "tf_defs.vh"

  typedef struct {
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } write_t;

  // writes taken by the slave and not yet applied, then applied and not answered
  write_t taken[$];
  write_t applied[$];
  logic [15:0] address_held;
  logic [31:0] data_held;
  logic [3:0] strobe_held;
  bit have_address;
  bit have_data;

  // register state that the host has written, committed on an OKAY response
  logic [2:0] irq_enable[8];
  bit drain_open[8];
  bit reset_open[8];

  // an enable write waiting for the irq line: 1 and 2 cycles after it applied
  bit candidate_first[8];
  bit candidate_second[8];
  logic [7:0] hit;

  function automatic int queue_of(logic [15:0] addr);
    return int'(addr[15:12]) - 1;
  endfunction

  function automatic bit is_queue_reg(logic [15:0] addr, logic [11:0] offset);
    return addr[15:12] >= 4'd1 && addr[15:12] <= 4'd8 && {addr[11:2], 2'b00} == offset;
  endfunction

  function automatic bit enable_only(write_t write);
    return write.strb[0] && write.data[TF_QCTRL_ENABLE_BIT] && !write.data[TF_QCTRL_DRAIN_BIT] &&
        !write.data[TF_QCTRL_RESET_BIT];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken.delete();
      applied.delete();
      have_address <= 0;
      have_data <= 0;
      hit <= 8'd0;
      for (int q = 0; q < 8; q++) begin
        irq_enable[q] <= 3'b000;
        drain_open[q] <= 0;
        reset_open[q] <= 0;
        candidate_first[q] <= 0;
        candidate_second[q] <= 0;
      end
    end else begin
      write_t write;
      bit address_now;
      bit data_now;

      // handshakes of this cycle
      address_now = have_address;
      data_now = have_data;
      write.addr = address_held;
      write.data = data_held;
      write.strb = strobe_held;
      if (s_axil_awvalid && s_axil_awready) begin
        write.addr = s_axil_awaddr;
        address_now = 1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        write.data = s_axil_wdata;
        write.strb = s_axil_wstrb;
        data_now = 1;
      end

      // the write taken in an earlier cycle applies now, unless a response is still open
      for (int q = 0; q < 8; q++) begin
        candidate_first[q]  <= 0;
        candidate_second[q] <= candidate_first[q];
      end
      if (taken.size() != 0 && applied.size() == 0) begin
        write_t now_applied;
        int q;
        now_applied = taken.pop_front();
        applied.push_back(now_applied);
        q = queue_of(now_applied.addr);
        if (is_queue_reg(now_applied.addr, TF_TQ_CTRL) && enable_only(now_applied) &&
            drain_open[q] && !reset_open[q] && irq_enable[q] == 3'b100)
          candidate_first[q] <= 1;
      end

      if (address_now && data_now) begin
        taken.push_back(write);
        address_now = 0;
        data_now = 0;
      end
      address_held <= write.addr;
      data_held <= write.data;
      strobe_held <= write.strb;
      have_address <= address_now;
      have_data <= data_now;

      // irq low one cycle after the enable and high the next
      for (int q = 0; q < 8; q++) begin
        hit[q] <= candidate_second[q] && irq[q];
        if (candidate_first[q] && irq[q]) candidate_second[q] <= 0;
      end

      // a drain or reset ends with IRQ_STATUS bit 2, the only enabled one
      for (int q = 0; q < 8; q++) begin
        if (irq[q] && irq_enable[q] == 3'b100 && !candidate_first[q]) begin
          drain_open[q] <= 0;
          reset_open[q] <= 0;
        end
      end

      // register state follows the responses
      if (s_axil_bvalid && s_axil_bready && applied.size() != 0) begin
        write_t answered;
        int q;
        answered = applied.pop_front();
        q = queue_of(answered.addr);
        if (s_axil_bresp == 2'b00) begin
          if (answered.addr[15:12] == 4'd0 && {answered.addr[11:2], 2'b00} == TF_REG_CTRL &&
              answered.strb[0] && answered.data[0]) begin
            for (int n = 0; n < 8; n++) begin
              irq_enable[n] <= 3'b000;
              drain_open[n] <= 0;
              reset_open[n] <= 0;
            end
          end else if (is_queue_reg(answered.addr, TF_TQ_IRQ_ENABLE) && answered.strb[0]) begin
            irq_enable[q] <= answered.data[2:0];
          end else if (is_queue_reg(answered.addr, TF_TQ_CTRL) && answered.strb[0] &&
                       !reset_open[q]) begin
            if (answered.data[TF_QCTRL_RESET_BIT]) begin
              reset_open[q] <= 1;
              drain_open[q] <= 0;
            end else if (answered.data[TF_QCTRL_DRAIN_BIT]) begin
              drain_open[q] <= 1;
            end else if (answered.data[TF_QCTRL_ENABLE_BIT]) begin
              drain_open[q] <= 0;
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int q = 0; q < 8; q++) if (rst_n && hit[q]) tf_qm_drain_cover_pkg::enable_at_drain_end++;
  end

  c_enable_at_drain_end :
  cover property (@(posedge clk) disable iff (!rst_n) |hit);

  // +cover_enable_at_drain_end makes a miss a failure
  final begin
    $display("QCTRL enable in the cycle a drain finished: %0d times",
             tf_qm_drain_cover_pkg::enable_at_drain_end);
    if ($test$plusargs("cover_enable_at_drain_end") &&
        tf_qm_drain_cover_pkg::enable_at_drain_end == 0)
      $display("FAIL c_enable_at_drain_end never hit");
  end

endmodule

bind tf_top tf_qm_drain_chk u_tf_qm_drain_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .irq           (irq)
);
