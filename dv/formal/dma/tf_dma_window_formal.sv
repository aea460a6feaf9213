// Formal harness of tf_dma with two clients (0 and the load path 1). Regions
// are free but fixed, requests, client handshakes and the AXI inputs are free,
// and every request is tagged with its queue and region at its port.
module tf_dma_window_formal #(
    parameter FOLLOW_BURSTS = 1
) (
    input        clk,
    input [ 1:0] rd_req_valid,
    input [ 5:0] rd_req_queue,
    input [ 1:0] rd_req_region,
    input [79:0] rd_req_addr,
    input [23:0] rd_req_beats,
    input [ 1:0] rd_ready,
    input [ 1:0] wr_req_valid,
    input [ 5:0] wr_req_queue,
    input [ 1:0] wr_req_region,
    input [79:0] wr_req_addr,
    input [23:0] wr_req_beats,
    input [ 1:0] wr_valid,
    input [ 1:0] wr_last,
    input [ 1:0] wr_resp_ready,
    input        m_axi_arready,
    input        m_axi_rvalid,
    input [ 3:0] m_axi_rid,
    input [ 1:0] m_axi_rresp,
    input        m_axi_rlast,
    input        m_axi_awready,
    input        m_axi_wready,
    input        m_axi_bvalid,
    input [ 3:0] m_axi_bid,
    input [ 1:0] m_axi_bresp
);

  localparam CLIENTS = 2;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // Regions are fixed for the whole run, which the WC rule guarantees while
  // any request of the queue is open. They are left undriven here and made
  // free constants by setundef in the script, because read_slang drops the
  // anyconst attribute.
  wire [319:0] window_base;
  wire [319:0] window_limit;
  wire [319:0] harq_base;
  wire [319:0] harq_limit;

  // clients give 32-byte aligned addresses
  always @(posedge clk) begin
    assume (!rd_req_valid[0] || rd_req_addr[4:0] == 5'd0);
    assume (!rd_req_valid[1] || rd_req_addr[44:40] == 5'd0);
    assume (!wr_req_valid[0] || wr_req_addr[4:0] == 5'd0);
    assume (!wr_req_valid[1] || wr_req_addr[44:40] == 5'd0);
  end

  wire [ 1:0] rd_req_ready;
  wire [ 1:0] wr_req_ready;
  wire [ 1:0] rd_valid;
  wire [ 1:0] rd_last;
  wire [ 3:0] rd_status;
  wire [ 1:0] wr_ready;
  wire [ 1:0] wr_resp_valid;
  wire [ 3:0] wr_resp_status;
  wire [ 7:0] dma_queue_busy;
  wire        m_axi_arvalid;
  wire [ 3:0] m_axi_arid;
  wire [39:0] m_axi_araddr;
  wire [ 7:0] m_axi_arlen;
  wire [ 2:0] m_axi_aruser;
  wire        m_axi_awvalid;
  wire [ 3:0] m_axi_awid;
  wire [39:0] m_axi_awaddr;
  wire [ 7:0] m_axi_awlen;
  wire [ 2:0] m_axi_awuser;

  /* verilator lint_off PINCONNECTEMPTY */
  tf_dma #(
      .CLIENTS           (CLIENTS),
      .READ_BUFFER_DEPTH ({9'd32, 9'd32}),
      .WRITE_BUFFER_DEPTH(32)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (),
      .m_axi_awburst  (),
      .m_axi_awlock   (),
      .m_axi_awcache  (),
      .m_axi_awprot   (),
      .m_axi_awuser   (m_axi_awuser),
      .m_axi_wvalid   (),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (),
      .m_axi_wstrb    (),
      .m_axi_wlast    (),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (),
      .m_axi_arburst  (),
      .m_axi_arlock   (),
      .m_axi_arcache  (),
      .m_axi_arprot   (),
      .m_axi_aruser   (m_axi_aruser),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (256'd0),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .rd_req_valid   (rd_req_valid),
      .rd_req_ready   (rd_req_ready),
      .rd_req_queue   (rd_req_queue),
      .rd_req_region  (rd_req_region),
      .rd_req_addr    (rd_req_addr),
      .rd_req_beats   (rd_req_beats),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd_data        (),
      .rd_last        (rd_last),
      .rd_status      (rd_status),
      .wr_req_valid   (wr_req_valid),
      .wr_req_ready   (wr_req_ready),
      .wr_req_queue   (wr_req_queue),
      .wr_req_region  (wr_req_region),
      .wr_req_addr    (wr_req_addr),
      .wr_req_beats   (wr_req_beats),
      .wr_valid       (wr_valid),
      .wr_ready       (wr_ready),
      .wr_data        (512'd0),
      .wr_strb        (64'd0),
      .wr_last        (wr_last),
      .wr_resp_valid  (wr_resp_valid),
      .wr_resp_ready  (wr_resp_ready),
      .wr_resp_status (wr_resp_status),
      .qm_window_base (window_base),
      .qm_window_limit(window_limit),
      .qm_harq_base   (harq_base),
      .qm_harq_limit  (harq_limit),
      .dma_queue_busy (dma_queue_busy)
  );

  // read engine
  tf_dma_window_engine #(
      .FOLLOW_BURSTS(FOLLOW_BURSTS)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .window_base(window_base),
      .window_limit(window_limit),
      .harq_base(harq_base),
      .harq_limit(harq_limit),
      .req_take(rd_req_valid & rd_req_ready),
      .req_queue(rd_req_queue),
      .req_region(rd_req_region),
      .req_addr(rd_req_addr),
      .req_beats(rd_req_beats),
      .request_write_pointer({
        dut.u_read.g_client[1].u_intake.u_request.write_pointer,
        dut.u_read.g_client[0].u_intake.u_request.write_pointer
      }),
      .request_read_pointer({
        dut.u_read.g_client[1].u_intake.u_request.read_pointer,
        dut.u_read.g_client[0].u_intake.u_request.read_pointer
      }),
      .request_count({
        dut.u_read.g_client[1].u_intake.u_request.entry_count,
        dut.u_read.g_client[0].u_intake.u_request.entry_count
      }),
      .request_full({
        dut.u_read.g_client[1].u_intake.u_request.fifo_full,
        dut.u_read.g_client[0].u_intake.u_request.fifo_full
      }),
      .request_valid({
        dut.u_read.g_client[1].u_intake.u_request.fifo_valid,
        dut.u_read.g_client[0].u_intake.u_request.fifo_valid
      }),
      .request_entry_0({
        dut.u_read.g_client[1].u_intake.u_request.fifo_entry[0],
        dut.u_read.g_client[0].u_intake.u_request.fifo_entry[0]
      }),
      .request_entry_1({
        dut.u_read.g_client[1].u_intake.u_request.fifo_entry[1],
        dut.u_read.g_client[0].u_intake.u_request.fifo_entry[1]
      }),
      .check_take(dut.u_read.read_check_take),
      .s1_valid(dut.u_read.u_check.check_valid_s1),
      .s1_client(dut.u_read.u_check.check_client_s1),
      .s1_queue(dut.u_read.u_check.check_queue_s1),
      .s1_region(dut.u_read.u_check.check_region_s1),
      .s1_addr(dut.u_read.u_check.check_addr_s1),
      .s1_beats(dut.u_read.u_check.check_beats_s1),
      .s2_valid(dut.u_read.u_check.check_valid_s2),
      .s2_client(dut.u_read.u_check.check_client_s2),
      .s2_queue(dut.u_read.u_check.check_queue_s2),
      .s2_addr(dut.u_read.u_check.check_addr_s2),
      .s2_beats(dut.u_read.u_check.check_beats_s2),
      .s2_base(dut.u_read.u_check.check_base_s2),
      .s2_limit(dut.u_read.u_check.check_limit_s2),
      .s2_end(dut.u_read.u_check.check_end_s2),
      .result_valid(dut.u_read.u_check.result_valid),
      .result_client(dut.u_read.u_check.result_client),
      .result_ok(dut.u_read.u_check.result_ok),
      .result_queue(dut.u_read.u_check.result_queue),
      .result_addr(dut.u_read.u_check.result_addr),
      .result_beats(dut.u_read.u_check.result_beats),
      .checked_push({
        dut.u_read.g_client[1].u_intake.u_checked.push,
        dut.u_read.g_client[0].u_intake.u_checked.push
      }),
      .checked_write_pointer({
        dut.u_read.g_client[1].u_intake.u_checked.write_pointer,
        dut.u_read.g_client[0].u_intake.u_checked.write_pointer
      }),
      .checked_read_pointer({
        dut.u_read.g_client[1].u_intake.u_checked.read_pointer,
        dut.u_read.g_client[0].u_intake.u_checked.read_pointer
      }),
      .checked_count({
        dut.u_read.g_client[1].u_intake.u_checked.entry_count,
        dut.u_read.g_client[0].u_intake.u_checked.entry_count
      }),
      .checked_full({
        dut.u_read.g_client[1].u_intake.u_checked.fifo_full,
        dut.u_read.g_client[0].u_intake.u_checked.fifo_full
      }),
      .checked_valid({
        dut.u_read.g_client[1].u_intake.u_checked.fifo_valid,
        dut.u_read.g_client[0].u_intake.u_checked.fifo_valid
      }),
      .checked_entry_0({
        dut.u_read.g_client[1].u_intake.u_checked.fifo_entry[0],
        dut.u_read.g_client[0].u_intake.u_checked.fifo_entry[0]
      }),
      .checked_entry_1({
        dut.u_read.g_client[1].u_intake.u_checked.fifo_entry[1],
        dut.u_read.g_client[0].u_intake.u_checked.fifo_entry[1]
      }),
      .split_load({
        dut.u_read.g_client[1].u_intake.u_split.split_load,
        dut.u_read.g_client[0].u_intake.u_split.split_load
      }),
      .split_more({
        dut.u_read.g_client[1].u_intake.u_split.split_more,
        dut.u_read.g_client[0].u_intake.u_split.split_more
      }),
      .split_source_valid({
        dut.u_read.g_client[1].u_intake.u_split.split_source_valid,
        dut.u_read.g_client[0].u_intake.u_split.split_source_valid
      }),
      .split_addr({
        dut.u_read.g_client[1].u_intake.u_split.split_addr,
        dut.u_read.g_client[0].u_intake.u_split.split_addr
      }),
      .split_remaining({
        dut.u_read.g_client[1].u_intake.u_split.split_remaining,
        dut.u_read.g_client[0].u_intake.u_split.split_remaining
      }),
      .split_queue({
        dut.u_read.g_client[1].u_intake.u_split.split_queue,
        dut.u_read.g_client[0].u_intake.u_split.split_queue
      }),
      .burst_valid({
        dut.u_read.g_client[1].u_intake.u_split.burst_valid,
        dut.u_read.g_client[0].u_intake.u_split.burst_valid
      }),
      .burst_addr({
        dut.u_read.g_client[1].u_intake.u_split.burst_addr,
        dut.u_read.g_client[0].u_intake.u_split.burst_addr
      }),
      .burst_length({
        dut.u_read.g_client[1].u_intake.u_split.burst_length,
        dut.u_read.g_client[0].u_intake.u_split.burst_length
      }),
      .burst_queue({
        dut.u_read.g_client[1].u_intake.u_split.burst_queue,
        dut.u_read.g_client[0].u_intake.u_split.burst_queue
      }),
      .address_push(dut.u_read.u_ar.push),
      .grant_client(dut.u_read.read_grant_client),
      .address_write_pointer(dut.u_read.u_ar.write_pointer),
      .address_read_pointer(dut.u_read.u_ar.read_pointer),
      .address_count(dut.u_read.u_ar.entry_count),
      .address_full(dut.u_read.u_ar.fifo_full),
      .address_valid(dut.u_read.u_ar.fifo_valid),
      .address_entry_0(dut.u_read.u_ar.fifo_entry[0]),
      .address_entry_1(dut.u_read.u_ar.fifo_entry[1]),
      .ax_valid(m_axi_arvalid),
      .ax_addr(m_axi_araddr),
      .ax_len(m_axi_arlen),
      .ax_user(m_axi_aruser)
  );

  // write engine
  tf_dma_window_engine #(
      .FOLLOW_BURSTS(FOLLOW_BURSTS)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .window_base(window_base),
      .window_limit(window_limit),
      .harq_base(harq_base),
      .harq_limit(harq_limit),
      .req_take(wr_req_valid & wr_req_ready),
      .req_queue(wr_req_queue),
      .req_region(wr_req_region),
      .req_addr(wr_req_addr),
      .req_beats(wr_req_beats),
      .request_write_pointer({
        dut.u_write.g_client[1].u_intake.u_request.write_pointer,
        dut.u_write.g_client[0].u_intake.u_request.write_pointer
      }),
      .request_read_pointer({
        dut.u_write.g_client[1].u_intake.u_request.read_pointer,
        dut.u_write.g_client[0].u_intake.u_request.read_pointer
      }),
      .request_count({
        dut.u_write.g_client[1].u_intake.u_request.entry_count,
        dut.u_write.g_client[0].u_intake.u_request.entry_count
      }),
      .request_full({
        dut.u_write.g_client[1].u_intake.u_request.fifo_full,
        dut.u_write.g_client[0].u_intake.u_request.fifo_full
      }),
      .request_valid({
        dut.u_write.g_client[1].u_intake.u_request.fifo_valid,
        dut.u_write.g_client[0].u_intake.u_request.fifo_valid
      }),
      .request_entry_0({
        dut.u_write.g_client[1].u_intake.u_request.fifo_entry[0],
        dut.u_write.g_client[0].u_intake.u_request.fifo_entry[0]
      }),
      .request_entry_1({
        dut.u_write.g_client[1].u_intake.u_request.fifo_entry[1],
        dut.u_write.g_client[0].u_intake.u_request.fifo_entry[1]
      }),
      .check_take(dut.u_write.write_check_take),
      .s1_valid(dut.u_write.u_check.check_valid_s1),
      .s1_client(dut.u_write.u_check.check_client_s1),
      .s1_queue(dut.u_write.u_check.check_queue_s1),
      .s1_region(dut.u_write.u_check.check_region_s1),
      .s1_addr(dut.u_write.u_check.check_addr_s1),
      .s1_beats(dut.u_write.u_check.check_beats_s1),
      .s2_valid(dut.u_write.u_check.check_valid_s2),
      .s2_client(dut.u_write.u_check.check_client_s2),
      .s2_queue(dut.u_write.u_check.check_queue_s2),
      .s2_addr(dut.u_write.u_check.check_addr_s2),
      .s2_beats(dut.u_write.u_check.check_beats_s2),
      .s2_base(dut.u_write.u_check.check_base_s2),
      .s2_limit(dut.u_write.u_check.check_limit_s2),
      .s2_end(dut.u_write.u_check.check_end_s2),
      .result_valid(dut.u_write.u_check.result_valid),
      .result_client(dut.u_write.u_check.result_client),
      .result_ok(dut.u_write.u_check.result_ok),
      .result_queue(dut.u_write.u_check.result_queue),
      .result_addr(dut.u_write.u_check.result_addr),
      .result_beats(dut.u_write.u_check.result_beats),
      .checked_push({
        dut.u_write.g_client[1].u_intake.u_checked.push,
        dut.u_write.g_client[0].u_intake.u_checked.push
      }),
      .checked_write_pointer({
        dut.u_write.g_client[1].u_intake.u_checked.write_pointer,
        dut.u_write.g_client[0].u_intake.u_checked.write_pointer
      }),
      .checked_read_pointer({
        dut.u_write.g_client[1].u_intake.u_checked.read_pointer,
        dut.u_write.g_client[0].u_intake.u_checked.read_pointer
      }),
      .checked_count({
        dut.u_write.g_client[1].u_intake.u_checked.entry_count,
        dut.u_write.g_client[0].u_intake.u_checked.entry_count
      }),
      .checked_full({
        dut.u_write.g_client[1].u_intake.u_checked.fifo_full,
        dut.u_write.g_client[0].u_intake.u_checked.fifo_full
      }),
      .checked_valid({
        dut.u_write.g_client[1].u_intake.u_checked.fifo_valid,
        dut.u_write.g_client[0].u_intake.u_checked.fifo_valid
      }),
      .checked_entry_0({
        dut.u_write.g_client[1].u_intake.u_checked.fifo_entry[0],
        dut.u_write.g_client[0].u_intake.u_checked.fifo_entry[0]
      }),
      .checked_entry_1({
        dut.u_write.g_client[1].u_intake.u_checked.fifo_entry[1],
        dut.u_write.g_client[0].u_intake.u_checked.fifo_entry[1]
      }),
      .split_load({
        dut.u_write.g_client[1].u_intake.u_split.split_load,
        dut.u_write.g_client[0].u_intake.u_split.split_load
      }),
      .split_more({
        dut.u_write.g_client[1].u_intake.u_split.split_more,
        dut.u_write.g_client[0].u_intake.u_split.split_more
      }),
      .split_source_valid({
        dut.u_write.g_client[1].u_intake.u_split.split_source_valid,
        dut.u_write.g_client[0].u_intake.u_split.split_source_valid
      }),
      .split_addr({
        dut.u_write.g_client[1].u_intake.u_split.split_addr,
        dut.u_write.g_client[0].u_intake.u_split.split_addr
      }),
      .split_remaining({
        dut.u_write.g_client[1].u_intake.u_split.split_remaining,
        dut.u_write.g_client[0].u_intake.u_split.split_remaining
      }),
      .split_queue({
        dut.u_write.g_client[1].u_intake.u_split.split_queue,
        dut.u_write.g_client[0].u_intake.u_split.split_queue
      }),
      .burst_valid({
        dut.u_write.g_client[1].u_intake.u_split.burst_valid,
        dut.u_write.g_client[0].u_intake.u_split.burst_valid
      }),
      .burst_addr({
        dut.u_write.g_client[1].u_intake.u_split.burst_addr,
        dut.u_write.g_client[0].u_intake.u_split.burst_addr
      }),
      .burst_length({
        dut.u_write.g_client[1].u_intake.u_split.burst_length,
        dut.u_write.g_client[0].u_intake.u_split.burst_length
      }),
      .burst_queue({
        dut.u_write.g_client[1].u_intake.u_split.burst_queue,
        dut.u_write.g_client[0].u_intake.u_split.burst_queue
      }),
      .address_push(dut.u_write.u_aw.push),
      .grant_client(dut.u_write.write_grant_client),
      .address_write_pointer(dut.u_write.u_aw.write_pointer),
      .address_read_pointer(dut.u_write.u_aw.read_pointer),
      .address_count(dut.u_write.u_aw.entry_count),
      .address_full(dut.u_write.u_aw.fifo_full),
      .address_valid(dut.u_write.u_aw.fifo_valid),
      .address_entry_0(dut.u_write.u_aw.fifo_entry[0]),
      .address_entry_1(dut.u_write.u_aw.fifo_entry[1]),
      .ax_valid(m_axi_awvalid),
      .ax_addr(m_axi_awaddr),
      .ax_len(m_axi_awlen),
      .ax_user(m_axi_awuser)
  );

endmodule
