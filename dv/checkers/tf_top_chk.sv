// Reset and AXI rules at the ports of tf_top, and the handshakes between its units
module tf_top_chk #(
    parameter ENGINES = 4,
    parameter CLIENTS = 9,
    parameter JOB_WIDTH = 744,
    parameter CLEAR_CYCLES = 17
) (
    input clk,
    input rst_n,
    input top_rst_n,
    input top_unit_rst_n,

    input s_axil_awready,
    input s_axil_wready,
    input s_axil_bvalid,
    input s_axil_arready,
    input s_axil_rvalid,

    input         m_axi_awvalid,
    input         m_axi_awready,
    input [  3:0] m_axi_awid,
    input [ 39:0] m_axi_awaddr,
    input [  7:0] m_axi_awlen,
    input [  2:0] m_axi_awuser,
    input         m_axi_wvalid,
    input         m_axi_wready,
    input [255:0] m_axi_wdata,
    input         m_axi_wlast,
    input         m_axi_bready,
    input         m_axi_arvalid,
    input         m_axi_arready,
    input [  3:0] m_axi_arid,
    input [ 39:0] m_axi_araddr,
    input [  7:0] m_axi_arlen,
    input [  2:0] m_axi_aruser,
    input         m_axi_rready,

    input [7:0] top_head_valid,
    input [7:0] top_head_pop,

    input [  ENGINES-1:0] top_job_valid,
    input [  ENGINES-1:0] top_job_ready,
    input                 top_job_slot,
    input [JOB_WIDTH-1:0] top_job_word,
    input [2*ENGINES-1:0] top_slot_busy,
    input [  ENGINES-1:0] top_cancel_valid,
    input                 top_cmd_valid,
    input                 top_cmd_ready,
    input [JOB_WIDTH-1:0] top_cmd_job,
    input [          1:0] top_cmd_engine,
    input                 top_cmd_slot,
    input                 top_cmd_cancel,

    input [ENGINES-1:0] top_load_valid,
    input [ENGINES-1:0] top_load_tail_valid,
    input [ENGINES-1:0] top_load_end_valid,

    input [          ENGINES-1:0] top_res_valid,
    input [          ENGINES-1:0] top_res_ready,
    input [ENGINES*JOB_WIDTH-1:0] top_res_job,
    input [        ENGINES*4-1:0] top_res_status,
    input [        ENGINES*5-1:0] top_res_half_iterations,
    input [       ENGINES*32-1:0] top_res_cycles,
    input                         top_end_valid,
    input                         top_end_ready,
    input [                  6:0] top_end_handle,
    input [                  3:0] top_end_status,
    input [                  4:0] top_end_half_iterations,
    input [                 31:0] top_end_cycles,
    input [                 31:0] top_end_used_cycles,

    input [7:0] top_table_clear,
    input       top_sch_invalidate_valid,
    input       top_invalidate_valid,
    input [2:0] top_invalidate_queue,
    input       top_invalidate_all_of_queue,

    input [   CLIENTS-1:0] top_rd_req_valid,
    input [   CLIENTS-1:0] top_rd_req_ready,
    input [ CLIENTS*3-1:0] top_rd_req_queue,
    input [   CLIENTS-1:0] top_rd_req_region,
    input [CLIENTS*40-1:0] top_rd_req_addr,
    input [CLIENTS*12-1:0] top_rd_req_beats,
    input [   CLIENTS-1:0] top_wr_req_valid,
    input [   CLIENTS-1:0] top_wr_req_ready,
    input [ CLIENTS*3-1:0] top_wr_req_queue,
    input [   CLIENTS-1:0] top_wr_req_region,
    input [CLIENTS*40-1:0] top_wr_req_addr,
    input [CLIENTS*12-1:0] top_wr_req_beats
);

  // nothing offered or taken while the synchronized reset is low
  a_quiet_in_reset :
  assert property (@(posedge clk) !top_rst_n |-> !s_axil_awready && !s_axil_wready &&
      !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !m_axi_awvalid &&
      !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready && !m_axi_rready)
  else $error("tf_top handshake signal high during reset");

  a_slave_waits_for_units :
  assert property (@(posedge clk) !top_unit_rst_n |-> !s_axil_awready && !s_axil_wready &&
      !s_axil_arready)
  else $error("tf_top register slave ready while the units are in reset");

  // master requests held with a stable payload
  a_aw_held :
  assert property (@(posedge clk) disable iff (!top_unit_rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awuser}
  ))
  else $error("tf_top AW dropped or changed before awready");

  a_w_held :
  assert property (@(posedge clk) disable iff (!top_unit_rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wlast
  ) && $stable(
      m_axi_wdata[31:0]
  ))
  else $error("tf_top W dropped or changed before wready");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!top_unit_rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_aruser}
  ))
  else $error("tf_top AR dropped or changed before arready");

  // IDs of the clients that read (0, 1 and 3 to 8) and write (0 to 3 and 8)
  a_read_ids :
  assert property (@(posedge clk) disable iff (!top_unit_rst_n)
      m_axi_arvalid |-> m_axi_arid != 4'd2 && m_axi_arid < 4'd9)
  else $error("tf_top read with ID %0d, which belongs to no reading client", m_axi_arid);

  a_write_ids :
  assert property (@(posedge clk) disable iff (!top_unit_rst_n)
      m_axi_awvalid |-> m_axi_awid < 4'd4 || m_axi_awid == 4'd8)
  else $error("tf_top write with ID %0d, which belongs to no writing client", m_axi_awid);

  // queue heads
  a_pop_one :
  assert property (@(posedge clk) disable iff (!top_unit_rst_n) $onehot0(top_head_pop))
  else $error("tf_top pops several queue heads at once: %b", top_head_pop);

  a_pop_valid_head :
  assert property (@(posedge clk) disable iff (!top_unit_rst_n)
      (top_head_pop & ~top_head_valid) == 8'd0)
  else $error("tf_top pops an empty head: pop %b, valid %b", top_head_pop, top_head_valid);

  // tf_sch dispatches in the cycle tf_rr takes the load command, so both
  // must name the same engine, slot and job.
  a_dispatch_one_hot :
  assert property (@(posedge clk) disable iff (!top_unit_rst_n) $onehot0(top_job_valid))
  else $error("tf_top dispatch to several engines: %b", top_job_valid);

  a_dispatch_with_command :
  assert property (@(posedge clk) disable iff (!top_unit_rst_n)
      |top_job_valid |-> top_cmd_valid && top_cmd_ready && !top_cmd_cancel &&
      top_job_valid[top_cmd_engine] && top_job_slot == top_cmd_slot &&
      top_job_word == top_cmd_job)
  else
    $error(
        "tf_top dispatch to engine %b slot %0d without its load command",
        top_job_valid,
        top_job_slot
    );

  a_command_with_dispatch :
  assert property (@(posedge clk) disable iff (!top_unit_rst_n)
      top_cmd_valid && top_cmd_ready && !top_cmd_cancel |-> top_job_valid[top_cmd_engine])
  else $error("tf_top load command for engine %0d without a dispatch", top_cmd_engine);

  a_cancel_one_hot :
  assert property (@(posedge clk) disable iff (!top_unit_rst_n) $onehot0(top_cancel_valid))
  else $error("tf_top cancel to several engines: %b", top_cancel_valid);

  a_command_held :
  assert property (@(posedge clk) disable iff (!top_unit_rst_n)
      top_cmd_valid && !top_cmd_ready |=> top_cmd_valid &&
      $stable(
      {top_cmd_job, top_cmd_engine, top_cmd_slot, top_cmd_cancel}
  ))
  else $error("tf_top load command dropped or changed before cmd_ready");

  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine
      a_dispatch_free_slot :
      assert property (@(posedge clk) disable iff (!top_unit_rst_n)
          top_job_valid[engine] |-> !top_slot_busy[2*engine+top_job_slot])
      else $error("tf_top dispatch into busy slot %0d of engine %0d", top_job_slot, engine);

      a_dispatch_taken :
      assert property (@(posedge clk) disable iff (!top_unit_rst_n)
          top_job_valid[engine] |-> top_job_ready[engine])
      else $error("tf_top dispatch to engine %0d while it is not ready", engine);

      a_result_held :
      assert property (@(posedge clk) disable iff (!top_unit_rst_n)
          top_res_valid[engine] && !top_res_ready[engine] |=> top_res_valid[engine] &&
          $stable(
          {
            top_res_job[engine*JOB_WIDTH+:JOB_WIDTH],
            top_res_status[engine*4+:4],
            top_res_half_iterations[engine*5+:5],
            top_res_cycles[engine*32+:32]
          }
      ))
      else $error("tf_top result of engine %0d dropped or changed before res_ready", engine);
    end
  endgenerate

  // load buses share their fields
  a_load_one_hot :
  assert property (@(posedge clk) disable iff (!top_unit_rst_n) $onehot0(
      top_load_valid
  ) && $onehot0(
      top_load_tail_valid
  ) && $onehot0(
      top_load_end_valid
  ))
  else $error("tf_top load bus drives several engines at once");

  // end reports
  a_end_held :
  assert property (@(posedge clk) disable iff (!top_unit_rst_n)
      top_end_valid && !top_end_ready |=> top_end_valid &&
      $stable(
      {top_end_handle, top_end_status, top_end_half_iterations, top_end_cycles, top_end_used_cycles}
  ))
  else $error("tf_top end report dropped or changed before end_ready");

  // table invalidation
  a_invalidate_source :
  assert property (@(posedge clk) disable iff (!top_unit_rst_n)
      top_invalidate_valid |-> top_invalidate_all_of_queue == !top_sch_invalidate_valid)
  else $error("tf_top invalidation of one table not from tf_sch");

  genvar queue;
  generate
    for (queue = 0; queue < 8; queue = queue + 1) begin : g_queue
      a_table_clear_sent :
      assert property (@(posedge clk) disable iff (!top_unit_rst_n)
          top_table_clear[queue] |-> ##[1:CLEAR_CYCLES] top_invalidate_valid &&
          top_invalidate_all_of_queue && top_invalidate_queue == queue)
      else $error("tf_top table clear of queue %0d not passed to the engines", queue);
    end
  endgenerate

  // DMA client requests held with a stable payload
  genvar client;
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_client
      a_read_request_held :
      assert property (@(posedge clk) disable iff (!top_unit_rst_n)
          top_rd_req_valid[client] && !top_rd_req_ready[client] |=> top_rd_req_valid[client] &&
          $stable(
          {
            top_rd_req_queue[client*3+:3],
            top_rd_req_region[client],
            top_rd_req_addr[client*40+:40],
            top_rd_req_beats[client*12+:12]
          }
      ))
      else $error("tf_top read request of client %0d dropped or changed before ready", client);

      a_write_request_held :
      assert property (@(posedge clk) disable iff (!top_unit_rst_n)
          top_wr_req_valid[client] && !top_wr_req_ready[client] |=> top_wr_req_valid[client] &&
          $stable(
          {
            top_wr_req_queue[client*3+:3],
            top_wr_req_region[client],
            top_wr_req_addr[client*40+:40],
            top_wr_req_beats[client*12+:12]
          }
      ))
      else $error("tf_top write request of client %0d dropped or changed before ready", client);
    end
  endgenerate

  // each code with each interleaver mode and each HARQ mode, over decoded jobs
  localparam int DESC_LSB = 7;
  localparam int CODE_BIT = DESC_LSB + 2;
  localparam int ILV_BIT = DESC_LSB + 3;
  localparam int HARQ_LSB = DESC_LSB + 11;

  covergroup decode_mode_cg with function sample (logic code, logic interleaver, logic [1:0] harq);
    code_cp: coverpoint code {bins lte_8_state = {1'b0}; bins ccsds_16_state = {1'b1};}
    interleaver_cp: coverpoint interleaver {bins qpp = {1'b0}; bins table_mode = {1'b1};}
    harq_cp: coverpoint harq {bins none = {2'd0}; bins combine = {2'd1}; bins store = {2'd2};}
    code_interleaver_harq: cross code_cp, interleaver_cp, harq_cp;
  endgroup

  decode_mode_cg decode_mode_cover = new;

  always @(posedge clk) begin
    if (top_unit_rst_n) begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (top_res_valid[engine] && top_res_ready[engine] && top_res_status[4*engine+:4] <= 4'd1)
          decode_mode_cover.sample(top_res_job[JOB_WIDTH*engine+CODE_BIT],
                                   top_res_job[JOB_WIDTH*engine+ILV_BIT],
                                   top_res_job[JOB_WIDTH*engine+HARQ_LSB+:2]);
      end
    end
  end

endmodule

bind tf_top tf_top_chk #(
    .ENGINES  (TF_ENGINES),
    .CLIENTS  (TF_DMA_CLIENTS),
    .JOB_WIDTH(TF_JOB_WIDTH)
) u_tf_top_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .top_rst_n                  (top_rst_n),
    .top_unit_rst_n             (top_unit_rst_n),
    .s_axil_awready             (s_axil_awready),
    .s_axil_wready              (s_axil_wready),
    .s_axil_bvalid              (s_axil_bvalid),
    .s_axil_arready             (s_axil_arready),
    .s_axil_rvalid              (s_axil_rvalid),
    .m_axi_awvalid              (m_axi_awvalid),
    .m_axi_awready              (m_axi_awready),
    .m_axi_awid                 (m_axi_awid),
    .m_axi_awaddr               (m_axi_awaddr),
    .m_axi_awlen                (m_axi_awlen),
    .m_axi_awuser               (m_axi_awuser),
    .m_axi_wvalid               (m_axi_wvalid),
    .m_axi_wready               (m_axi_wready),
    .m_axi_wdata                (m_axi_wdata),
    .m_axi_wlast                (m_axi_wlast),
    .m_axi_bready               (m_axi_bready),
    .m_axi_arvalid              (m_axi_arvalid),
    .m_axi_arready              (m_axi_arready),
    .m_axi_arid                 (m_axi_arid),
    .m_axi_araddr               (m_axi_araddr),
    .m_axi_arlen                (m_axi_arlen),
    .m_axi_aruser               (m_axi_aruser),
    .m_axi_rready               (m_axi_rready),
    .top_head_valid             (top_head_valid),
    .top_head_pop               (top_head_pop),
    .top_job_valid              (top_job_valid),
    .top_job_ready              (top_job_ready),
    .top_job_slot               (top_job_slot),
    .top_job_word               (top_job_word),
    .top_slot_busy              (top_slot_busy),
    .top_cancel_valid           (top_cancel_valid),
    .top_cmd_valid              (top_cmd_valid),
    .top_cmd_ready              (top_cmd_ready),
    .top_cmd_job                (top_cmd_job),
    .top_cmd_engine             (top_cmd_engine),
    .top_cmd_slot               (top_cmd_slot),
    .top_cmd_cancel             (top_cmd_cancel),
    .top_load_valid             (top_load_valid),
    .top_load_tail_valid        (top_load_tail_valid),
    .top_load_end_valid         (top_load_end_valid),
    .top_res_valid              (top_res_valid),
    .top_res_ready              (top_res_ready),
    .top_res_job                (top_res_job),
    .top_res_status             (top_res_status),
    .top_res_half_iterations    (top_res_half_iterations),
    .top_res_cycles             (top_res_cycles),
    .top_end_valid              (top_end_valid),
    .top_end_ready              (top_end_ready),
    .top_end_handle             (top_end_handle),
    .top_end_status             (top_end_status),
    .top_end_half_iterations    (top_end_half_iterations),
    .top_end_cycles             (top_end_cycles),
    .top_end_used_cycles        (top_end_used_cycles),
    .top_table_clear            (top_table_clear),
    .top_sch_invalidate_valid   (top_sch_invalidate_valid),
    .top_invalidate_valid       (top_invalidate_valid),
    .top_invalidate_queue       (top_invalidate_queue),
    .top_invalidate_all_of_queue(top_invalidate_all_of_queue),
    .top_rd_req_valid           (top_rd_req_valid),
    .top_rd_req_ready           (top_rd_req_ready),
    .top_rd_req_queue           (top_rd_req_queue),
    .top_rd_req_region          (top_rd_req_region),
    .top_rd_req_addr            (top_rd_req_addr),
    .top_rd_req_beats           (top_rd_req_beats),
    .top_wr_req_valid           (top_wr_req_valid),
    .top_wr_req_ready           (top_wr_req_ready),
    .top_wr_req_queue           (top_wr_req_queue),
    .top_wr_req_region          (top_wr_req_region),
    .top_wr_req_addr            (top_wr_req_addr),
    .top_wr_req_beats           (top_wr_req_beats)
);
