// tf_qm register file against the register table of doc/interface.rst

module tf_qm_regs_tb;

  import tf_tb_pkg::*;

  localparam logic [1:0] OKAY = TF_AXI_RESP_OKAY;
  localparam logic [1:0] SLVERR = TF_AXI_RESP_SLVERR;
  localparam longint WATCHDOG_CYCLES = 40000;

  logic clk = 1'b0;
  // power-on reset, asserted before the first edge
  logic rst_n = 1'b0;
  longint cycle = 0;
  longint max_cycles = WATCHDOG_CYCLES;

  always #1.3 clk = !clk;

  // AXI4-Lite
  wire        axil_awvalid;
  wire        axil_awready;
  wire [15:0] axil_awaddr;
  wire [ 2:0] axil_awprot;
  wire        axil_wvalid;
  wire        axil_wready;
  wire [31:0] axil_wdata;
  wire [ 3:0] axil_wstrb;
  wire        axil_bvalid;
  wire        axil_bready;
  wire [ 1:0] axil_bresp;
  wire        axil_arvalid;
  wire        axil_arready;
  wire [15:0] axil_araddr;
  wire [ 2:0] axil_arprot;
  wire        axil_rvalid;
  wire        axil_rready;
  wire [31:0] axil_rdata;
  wire [ 1:0] axil_rresp;
  wire [ 7:0] irq;

  // DMA requests, none expected while no ring holds an entry
  wire        qm_rd_req_valid;
  wire        qm_wr_req_valid;
  wire        qm_wr_valid;
  wire [ 7:0] qm_head_valid;

  // a DMA transaction of the queue still open, which keeps it from idle
  logic [ 7:0] dma_queue_busy = 8'd0;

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

  tf_qm u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .unit_rst_n            (rst_n),
      .s_axil_awvalid        (axil_awvalid),
      .s_axil_awready        (axil_awready),
      .s_axil_awaddr         (axil_awaddr),
      .s_axil_awprot         (axil_awprot),
      .s_axil_wvalid         (axil_wvalid),
      .s_axil_wready         (axil_wready),
      .s_axil_wdata          (axil_wdata),
      .s_axil_wstrb          (axil_wstrb),
      .s_axil_bvalid         (axil_bvalid),
      .s_axil_bready         (axil_bready),
      .s_axil_bresp          (axil_bresp),
      .s_axil_arvalid        (axil_arvalid),
      .s_axil_arready        (axil_arready),
      .s_axil_araddr         (axil_araddr),
      .s_axil_arprot         (axil_arprot),
      .s_axil_rvalid         (axil_rvalid),
      .s_axil_rready         (axil_rready),
      .s_axil_rdata          (axil_rdata),
      .s_axil_rresp          (axil_rresp),
      .irq                   (irq),
      .qm_rd_req_valid       (qm_rd_req_valid),
      .dma_rd_req_ready      (1'b0),
      .qm_rd_req_queue       (),
      .qm_rd_req_region      (),
      .qm_rd_req_addr        (),
      .qm_rd_req_beats       (),
      .dma_rd_valid          (1'b0),
      .qm_rd_ready           (),
      .dma_rd_data           (256'd0),
      .dma_rd_last           (1'b0),
      .dma_rd_status         (2'd0),
      .qm_wr_req_valid       (qm_wr_req_valid),
      .dma_wr_req_ready      (1'b0),
      .qm_wr_req_queue       (),
      .qm_wr_req_region      (),
      .qm_wr_req_addr        (),
      .qm_wr_req_beats       (),
      .qm_wr_valid           (qm_wr_valid),
      .dma_wr_ready          (1'b0),
      .qm_wr_data            (),
      .qm_wr_strb            (),
      .qm_wr_last            (),
      .dma_wr_resp_valid     (1'b0),
      .qm_wr_resp_ready      (),
      .dma_wr_resp_status    (2'd0),
      .qm_window_base        (),
      .qm_window_limit       (),
      .qm_harq_base          (),
      .qm_harq_limit         (),
      .dma_queue_busy        (dma_queue_busy),
      .qm_head_valid         (qm_head_valid),
      .qm_head_job           (),
      .sch_head_pop          (8'd0),
      .sch_return_valid      (1'b0),
      .sch_return_ready      (),
      .sch_return_job        ('0),
      .end_valid             (1'b0),
      .end_ready             (),
      .end_handle            (7'd0),
      .end_status            (4'd0),
      .end_half_iterations   (5'd0),
      .end_cycles            (32'd0),
      .qm_abort_mask         (),
      .stat_queue            (),
      .stat_select           (),
      .stat_value            (64'd0),
      .qm_stat_clear         (),
      .qm_table_clear        (),
      .qm_unit_reset         (),
      .qm_weight             (),
      .qm_inflight_cap       (),
      .qm_latency_class      (),
      .qm_drr_quantum        (),
      .qm_half_iteration_cost(),
      .qm_correction_clamp   ()
  );

  // cycle watchdog, +max_cycles=N
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  always @(posedge clk) begin
    if (rst_n && (qm_rd_req_valid || qm_wr_req_valid || qm_wr_valid || |qm_head_valid))
      fail("request or queue head with every ring empty");
  end

  reg_t regs[$];

  function automatic bit named(reg_t r, string suffix);
    return r.name.substr(r.name.len() - suffix.len(), r.name.len() - 1) == suffix;
  endfunction

  // An access that starts in the cycle that the last one ended keeps its
  // valid low in this testbench, so every access waits a cycle first.
  task automatic reg_write(logic [15:0] addr, logic [31:0] data);
    @(posedge clk);
    u_axil.write(addr, data, 4'hF, OKAY);
  endtask

  task automatic reg_expect(logic [15:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    @(posedge clk);
    u_axil.read(addr, data, resp);
    check_eq($sformatf("read response at 0x%04h", addr), resp, OKAY);
    check_eq($sformatf("%s (0x%04h)", what, addr), data, expected);
  endtask

  // A write of a WC register with a value other than the one it holds,
  // answered as expected and read back as the register should then hold.
  task automatic checked_write(logic [15:0] addr, logic [1:0] expected_resp, string when);
    reg_t target;
    logic [31:0] previous;
    logic [31:0] value;
    logic [ 1:0] resp;
    foreach (regs[i]) if (regs[i].addr == addr) target = regs[i];
    @(posedge clk);
    u_axil.read(addr, previous, resp);
    if (named(target, "SIZE")) value = (previous % 12) + 1;
    else value = ($urandom & target.bits) ^ (target.bits & -target.bits);
    if ((value & target.bits) == previous) value = value ^ (target.bits & -target.bits);
    @(posedge clk);
    u_axil.write(addr, value, 4'hF, expected_resp);
    reg_expect(addr, expected_resp == OKAY ? (value & target.bits) : previous,
               {target.name, " ", when});
  endtask

  initial begin
    int seed;
    logic [31:0] value;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    register_map(regs);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    // reset values
    foreach (regs[i]) reg_expect(regs[i].addr, regs[i].reset, {regs[i].name, " after reset"});
    check_eq("irq lines after reset", irq, 0);

    // RO ignores writes, RW and WC (queue idle) read back their bits
    foreach (regs[i]) begin
      if (regs[i].access == RO) begin
        reg_write(regs[i].addr, $urandom);
        reg_expect(regs[i].addr, regs[i].reset, {regs[i].name, " after a write"});
      end else if ((regs[i].access == RW || regs[i].access == WC) &&
                   !named(regs[i], "TAIL") && !named(regs[i], "HEAD")) begin
        repeat (3) begin
          value = named(regs[i], "SIZE") ? random_range(1, 12) : $urandom;
          reg_write(regs[i].addr, value);
          reg_expect(regs[i].addr, value & regs[i].bits, {regs[i].name, " read-back"});
        end
      end
    end

    // Only the enable that follows a queue reset clears the ring pointers,
    // so CPL_HEAD keeps its value through the first enable after rst_n. The
    // descriptor ring stays empty.
    for (int q = 0; q < 8; q++) begin
      value = 32'(random_range(1, 4095));
      reg_write(tenant_reg(q, TF_TQ_DESC_SIZE), 12);
      reg_write(tenant_reg(q, TF_TQ_DESC_TAIL), 0);
      reg_write(tenant_reg(q, TF_TQ_CPL_SIZE), 12);
      reg_write(tenant_reg(q, TF_TQ_CPL_HEAD), value);
      reg_write(tenant_reg(q, TF_TQ_CTRL), 1);
      reg_expect(tenant_reg(q, TF_TQ_CPL_HEAD), value, $sformatf("queue %0d CPL_HEAD after the first enable", q));
      reg_write(tenant_reg(q, TF_TQ_CTRL), 0);
    end

    // The window and ring registers of a disabled queue take writes only
    // while it is idle, with SLVERR and the old value kept before that.
    for (int q = 0; q < 8; q++) begin
      logic [15:0] locked[$];
      locked.delete();
      for (int n = 0; n < 8; n++) locked.push_back(priv_queue_reg(q, 8'(4 * n)));
      locked.push_back(tenant_reg(q, TF_TQ_DESC_BASE_LO));
      locked.push_back(tenant_reg(q, TF_TQ_DESC_BASE_HI));
      locked.push_back(tenant_reg(q, TF_TQ_DESC_SIZE));
      locked.push_back(tenant_reg(q, TF_TQ_CPL_BASE_LO));
      locked.push_back(tenant_reg(q, TF_TQ_CPL_BASE_HI));
      locked.push_back(tenant_reg(q, TF_TQ_CPL_SIZE));

      dma_queue_busy = 8'd1 << q;
      reg_expect(tenant_reg(q, TF_TQ_STATUS), 32'd0,
                 $sformatf("queue %0d QSTATUS while disabled and busy", q));
      foreach (locked[n]) checked_write(locked[n], SLVERR, "while disabled and busy");

      dma_queue_busy = 8'd0;
      reg_expect(tenant_reg(q, TF_TQ_STATUS), 32'd1 << TF_QSTAT_IDLE_BIT,
                 $sformatf("queue %0d QSTATUS once idle", q));
      foreach (locked[n]) checked_write(locked[n], OKAY, "once idle");
    end

    repeat (10) @(posedge clk);
    if (errors == 0) $display("PASS qm_regs: %0d checks, seed %0d", checks, seed);
    else $display("FAIL qm_regs: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
