// Top-level testbench of tf_top, test chosen with +test=NAME and +seed=N

module tf_tb_top;

  import tf_tb_pkg::*;

  logic clk = 0;
  // power-on reset, asserted at time zero before the first edge
  logic rst_n = 1;
  longint cycle;
  longint max_cycles;
  string test_name;
  // set by a test whose measured figure misses its target, ends the summary line
  string missed_target = "";
  int seed;

  always #1.3 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // AXI4-Lite
  wire         axil_awvalid;
  wire         axil_awready;
  wire [ 15:0] axil_awaddr;
  wire [  2:0] axil_awprot;
  wire         axil_wvalid;
  wire         axil_wready;
  wire [ 31:0] axil_wdata;
  wire [  3:0] axil_wstrb;
  wire         axil_bvalid;
  wire         axil_bready;
  wire [  1:0] axil_bresp;
  wire         axil_arvalid;
  wire         axil_arready;
  wire [ 15:0] axil_araddr;
  wire [  2:0] axil_arprot;
  wire         axil_rvalid;
  wire         axil_rready;
  wire [ 31:0] axil_rdata;
  wire [  1:0] axil_rresp;

  // AXI4 master
  wire         axi_awvalid;
  wire         axi_awready;
  wire [  3:0] axi_awid;
  wire [ 39:0] axi_awaddr;
  wire [  7:0] axi_awlen;
  wire [  2:0] axi_awsize;
  wire [  1:0] axi_awburst;
  wire         axi_awlock;
  wire [  3:0] axi_awcache;
  wire [  2:0] axi_awprot;
  wire [  2:0] axi_awuser;
  wire         axi_wvalid;
  wire         axi_wready;
  wire [255:0] axi_wdata;
  wire [ 31:0] axi_wstrb;
  wire         axi_wlast;
  wire         axi_bvalid;
  wire         axi_bready;
  wire [  3:0] axi_bid;
  wire [  1:0] axi_bresp;
  wire         axi_arvalid;
  wire         axi_arready;
  wire [  3:0] axi_arid;
  wire [ 39:0] axi_araddr;
  wire [  7:0] axi_arlen;
  wire [  2:0] axi_arsize;
  wire [  1:0] axi_arburst;
  wire         axi_arlock;
  wire [  3:0] axi_arcache;
  wire [  2:0] axi_arprot;
  wire [  2:0] axi_aruser;
  wire         axi_rvalid;
  wire         axi_rready;
  wire [  3:0] axi_rid;
  wire [255:0] axi_rdata;
  wire [  1:0] axi_rresp;
  wire         axi_rlast;

  wire [  7:0] irq;

  tf_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(axil_awvalid),
      .s_axil_awready(axil_awready),
      .s_axil_awaddr (axil_awaddr),
      .s_axil_awprot (axil_awprot),
      .s_axil_wvalid (axil_wvalid),
      .s_axil_wready (axil_wready),
      .s_axil_wdata  (axil_wdata),
      .s_axil_wstrb  (axil_wstrb),
      .s_axil_bvalid (axil_bvalid),
      .s_axil_bready (axil_bready),
      .s_axil_bresp  (axil_bresp),
      .s_axil_arvalid(axil_arvalid),
      .s_axil_arready(axil_arready),
      .s_axil_araddr (axil_araddr),
      .s_axil_arprot (axil_arprot),
      .s_axil_rvalid (axil_rvalid),
      .s_axil_rready (axil_rready),
      .s_axil_rdata  (axil_rdata),
      .s_axil_rresp  (axil_rresp),
      .m_axi_awvalid (axi_awvalid),
      .m_axi_awready (axi_awready),
      .m_axi_awid    (axi_awid),
      .m_axi_awaddr  (axi_awaddr),
      .m_axi_awlen   (axi_awlen),
      .m_axi_awsize  (axi_awsize),
      .m_axi_awburst (axi_awburst),
      .m_axi_awlock  (axi_awlock),
      .m_axi_awcache (axi_awcache),
      .m_axi_awprot  (axi_awprot),
      .m_axi_awuser  (axi_awuser),
      .m_axi_wvalid  (axi_wvalid),
      .m_axi_wready  (axi_wready),
      .m_axi_wdata   (axi_wdata),
      .m_axi_wstrb   (axi_wstrb),
      .m_axi_wlast   (axi_wlast),
      .m_axi_bvalid  (axi_bvalid),
      .m_axi_bready  (axi_bready),
      .m_axi_bid     (axi_bid),
      .m_axi_bresp   (axi_bresp),
      .m_axi_arvalid (axi_arvalid),
      .m_axi_arready (axi_arready),
      .m_axi_arid    (axi_arid),
      .m_axi_araddr  (axi_araddr),
      .m_axi_arlen   (axi_arlen),
      .m_axi_arsize  (axi_arsize),
      .m_axi_arburst (axi_arburst),
      .m_axi_arlock  (axi_arlock),
      .m_axi_arcache (axi_arcache),
      .m_axi_arprot  (axi_arprot),
      .m_axi_aruser  (axi_aruser),
      .m_axi_rvalid  (axi_rvalid),
      .m_axi_rready  (axi_rready),
      .m_axi_rid     (axi_rid),
      .m_axi_rdata   (axi_rdata),
      .m_axi_rresp   (axi_rresp),
      .m_axi_rlast   (axi_rlast),
      .irq           (irq)
  );

  // Bus models, reset together with the DUT
  tf_axil_master u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(axil_awvalid),
      .awready(axil_awready),
      .awaddr (axil_awaddr),
      .awprot (axil_awprot),
      .wvalid (axil_wvalid),
      .wready (axil_wready),
      .wdata  (axil_wdata),
      .wstrb  (axil_wstrb),
      .bvalid (axil_bvalid),
      .bready (axil_bready),
      .bresp  (axil_bresp),
      .arvalid(axil_arvalid),
      .arready(axil_arready),
      .araddr (axil_araddr),
      .arprot (axil_arprot),
      .rvalid (axil_rvalid),
      .rready (axil_rready),
      .rdata  (axil_rdata),
      .rresp  (axil_rresp)
  );

  tf_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(axi_awvalid),
      .awready(axi_awready),
      .awid   (axi_awid),
      .awaddr (axi_awaddr),
      .awlen  (axi_awlen),
      .awuser (axi_awuser),
      .wvalid (axi_wvalid),
      .wready (axi_wready),
      .wdata  (axi_wdata),
      .wstrb  (axi_wstrb),
      .wlast  (axi_wlast),
      .bvalid (axi_bvalid),
      .bready (axi_bready),
      .bid    (axi_bid),
      .bresp  (axi_bresp),
      .arvalid(axi_arvalid),
      .arready(axi_arready),
      .arid   (axi_arid),
      .araddr (axi_araddr),
      .arlen  (axi_arlen),
      .aruser (axi_aruser),
      .rvalid (axi_rvalid),
      .rready (axi_rready),
      .rid    (axi_rid),
      .rdata  (axi_rdata),
      .rresp  (axi_rresp),
      .rlast  (axi_rlast)
  );

  tf_axi_window_mon u_window_mon (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(axi_awvalid),
      .awready(axi_awready),
      .awaddr (axi_awaddr),
      .awlen  (axi_awlen),
      .awuser (axi_awuser),
      .wvalid (axi_wvalid),
      .wready (axi_wready),
      .wstrb  (axi_wstrb),
      .arvalid(axi_arvalid),
      .arready(axi_arready),
      .araddr (axi_araddr),
      .arlen  (axi_arlen),
      .aruser (axi_aruser)
  );

  // Protocol checkers
  tf_axi_chk #(
      .LITE(0),
      .DUT_IS_MASTER(1)
  ) u_axi_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(axi_awvalid),
      .awready(axi_awready),
      .awid   (axi_awid),
      .awaddr (axi_awaddr),
      .awlen  (axi_awlen),
      .awsize (axi_awsize),
      .awburst(axi_awburst),
      .awlock (axi_awlock),
      .awcache(axi_awcache),
      .awprot (axi_awprot),
      .awuser (axi_awuser),
      .wvalid (axi_wvalid),
      .wready (axi_wready),
      .wdata  (axi_wdata),
      .wstrb  (axi_wstrb),
      .wlast  (axi_wlast),
      .bvalid (axi_bvalid),
      .bready (axi_bready),
      .bid    (axi_bid),
      .bresp  (axi_bresp),
      .arvalid(axi_arvalid),
      .arready(axi_arready),
      .arid   (axi_arid),
      .araddr (axi_araddr),
      .arlen  (axi_arlen),
      .arsize (axi_arsize),
      .arburst(axi_arburst),
      .arlock (axi_arlock),
      .arcache(axi_arcache),
      .arprot (axi_arprot),
      .aruser (axi_aruser),
      .rvalid (axi_rvalid),
      .rready (axi_rready),
      .rid    (axi_rid),
      .rdata  (axi_rdata),
      .rresp  (axi_rresp),
      .rlast  (axi_rlast)
  );

  tf_axi_chk #(
      .LITE(1),
      .DUT_IS_MASTER(0),
      .ADDR_WIDTH(16),
      .DATA_WIDTH(32),
      .ID_WIDTH(1),
      .USER_WIDTH(1)
  ) u_axil_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(axil_awvalid),
      .awready(axil_awready),
      .awid   (1'b0),
      .awaddr (axil_awaddr),
      .awlen  (8'd0),
      .awsize (3'd2),
      .awburst(2'b01),
      .awlock (1'b0),
      .awcache(4'b0011),
      .awprot (axil_awprot),
      .awuser (1'b0),
      .wvalid (axil_wvalid),
      .wready (axil_wready),
      .wdata  (axil_wdata),
      .wstrb  (axil_wstrb),
      .wlast  (1'b1),
      .bvalid (axil_bvalid),
      .bready (axil_bready),
      .bid    (1'b0),
      .bresp  (axil_bresp),
      .arvalid(axil_arvalid),
      .arready(axil_arready),
      .arid   (1'b0),
      .araddr (axil_araddr),
      .arlen  (8'd0),
      .arsize (3'd2),
      .arburst(2'b01),
      .arlock (1'b0),
      .arcache(4'b0011),
      .arprot (axil_arprot),
      .aruser (1'b0),
      .rvalid (axil_rvalid),
      .rready (axil_rready),
      .rid    (1'b0),
      .rdata  (axil_rdata),
      .rresp  (axil_rresp),
      .rlast  (1'b1)
  );

  tf_tb_host u_host (
      .clk  (clk),
      .rst_n(rst_n),
      .irq  (irq)
  );

  tf_tb_decode u_decode (
      .clk  (clk),
      .rst_n(rst_n),
      .irq  (irq)
  );

  tf_tb_codec u_codec (
      .clk  (clk),
      .rst_n(rst_n),
      .irq  (irq)
  );

  tf_tb_corner u_corner (
      .clk  (clk),
      .rst_n(rst_n),
      .irq  (irq)
  );

  tf_tb_tests u_tests (
      .clk  (clk),
      .rst_n(rst_n),
      .irq  (irq)
  );

  tf_tb_load_mon u_load_mon (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Registers start random, and a reset net that starts low (the output of a
  // synchronizer) resets its flops only at the first clock edge. Assertions
  // are therefore off for that edge and on for the rest of the reset.
  initial begin
    $assertoff;
    @(negedge clk);
    $asserton;
  end

  // Reset, asserted between edges and released on an edge
  task automatic assert_reset();
    #0.4;
    rst_n = 0;
  endtask

  task automatic release_reset();
    @(posedge clk);
    rst_n <= 1;
  endtask

  // Verdict
  bit finished;

  task automatic finish_test(string reason = "");
    int total_errors;
    if (finished) return;
    finished = 1;
    for (int q = 0; q < 8; q++) begin
      if (u_host.h.outstanding_any(q) != 0)
        fail($sformatf(
             "queue %0d has %0d descriptors without a completion at the end",
             q,
             u_host.h.outstanding_any(
                 q
             )
             ));
    end

    total_errors = errors + u_axi_chk.errors + u_axil_chk.errors;
    if (reason != "") total_errors++;

    if (checks == 0) $display("FAIL %s seed=%0d: the test made no checks", test_name, seed);
    else if (total_errors != 0)
      $display(
          "FAIL %s seed=%0d: %0d errors (%0d protocol) in %0d checks, %0d cycles %s",
          test_name,
          seed,
          total_errors,
          u_axi_chk.errors + u_axil_chk.errors,
          checks,
          cycle,
          reason
      );
    else $display("PASS %s seed=%0d: %0d checks, %0d cycles", test_name, seed, checks, cycle);
    $finish;
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle >= max_cycles && !finished)
      finish_test($sformatf("watchdog expired after %0d cycles", max_cycles));
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    void'($urandom(seed));

    rst_n = 0;
    repeat (8) @(posedge clk);
    release_reset();
    repeat (4) @(posedge clk);

    u_tests.t.run(test_name);
    finish_test(missed_target);
  end

endmodule
