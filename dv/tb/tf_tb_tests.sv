// Top-level tests of the queue manager and DMA, one task per test
module tf_tb_tests (
    input       clk,
    input       rst_n,
    input [7:0] irq
);

  import tf_tb_pkg::*;

  localparam logic [1:0] OKAY = TF_AXI_RESP_OKAY;
  localparam logic [1:0] SLVERR = TF_AXI_RESP_SLVERR;

  // Ring registers of a tenant page
  localparam logic [11:0] RING_REGS[6] = '{
      TF_TQ_DESC_BASE_LO,
      TF_TQ_DESC_BASE_HI,
      TF_TQ_DESC_SIZE,
      TF_TQ_CPL_BASE_LO,
      TF_TQ_CPL_BASE_HI,
      TF_TQ_CPL_SIZE
  };

  // descriptor read requests of each queue
  longint fetch_requests[8];

  always @(posedge clk) begin
    if (tf_tb_top.axi_arvalid && tf_tb_top.axi_arready && tf_tb_top.axi_arid == 4'(TF_DMA_CLIENT_QM))
      fetch_requests[tf_tb_top.axi_aruser]++;
  end

  // Register writes, completion records and irq edges, in cycles of tf_tb_top.
  // A register write is applied in the cycle after its later handshake, and
  // the bus model has one write open at a time.
  longint write_applied_at;
  bit lite_address;
  bit lite_data;
  bit record_armed;
  longint record_aw_at;
  longint record_b_at;
  longint irq_rose_at[8];
  longint irq_fell_at[8];
  logic [7:0] irq_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      lite_address <= 0;
      lite_data <= 0;
      irq_before <= 8'd0;
    end else begin
      bit address_done;
      bit data_done;
      longint now;
      now = tf_tb_top.cycle;
      address_done = lite_address || (tf_tb_top.axil_awvalid && tf_tb_top.axil_awready);
      data_done = lite_data || (tf_tb_top.axil_wvalid && tf_tb_top.axil_wready);
      if (address_done && data_done) begin
        write_applied_at = now + 1;
        address_done = 0;
        data_done = 0;
      end
      lite_address <= address_done;
      lite_data <= data_done;

      if (tf_tb_top.axi_awvalid && tf_tb_top.axi_awready &&
          tf_tb_top.axi_awid == 4'(TF_DMA_CLIENT_QM) && record_armed) begin
        record_aw_at = now;
        record_armed = 0;
      end
      if (tf_tb_top.axi_bvalid && tf_tb_top.axi_bready && tf_tb_top.axi_bid == 4'(TF_DMA_CLIENT_QM))
        record_b_at = now;

      for (int q = 0; q < 8; q++) begin
        if (irq[q] && !irq_before[q]) irq_rose_at[q] = now;
        if (!irq[q] && irq_before[q]) irq_fell_at[q] = now;
      end
      irq_before <= irq;
    end
  end

  class tests_c;

    task automatic run(string name);
      case (name)
        "reg_reset": test_reg_reset();
        "bad_descriptors": test_bad_descriptors();
        "cpl_ring_full": test_cpl_ring_full();
        "ring_outside_window": test_ring_outside_window();
        "window_write_busy": test_window_write_busy();
        "ring_write_busy": test_ring_write_busy();
        "drain_and_reset": test_drain_and_reset();
        "global_reset": test_global_reset();
        "soft_reset": test_soft_reset();
        "same_cycle_rw": test_same_cycle_rw();
        "bus_error": test_bus_error();
        "queue_reset_fetch": test_queue_reset_fetch();
        "enable_at_drain_end": test_enable_at_drain_end();
        default:
        if (name.substr(0, 6) == "corner_" || name.substr(0, 2) == "dr_") u_corner.c.run(name);
        else if (name.substr(0, 6) == "decode_" || name.substr(0, 3) == "top_") u_decode.d.run(name);
        else if (name.substr(0, 5) == "codec_") u_codec.c.run(name);
        else fail($sformatf("unknown test '%s'", name));
      endcase
    endtask

    // Memory timing used by most tests
    task automatic memory_random(int stall_percent = 25, int latency_max = 40);
      u_mem.latency_min = 1;
      u_mem.latency_max = latency_max;
      u_mem.fixed_latency = 0;
      u_mem.aw_stall_percent = stall_percent;
      u_mem.w_stall_percent = stall_percent;
      u_mem.b_stall_percent = stall_percent;
      u_mem.ar_stall_percent = stall_percent;
      u_mem.r_stall_percent = stall_percent;
      u_mem.interleave = 1;
      if ($test$plusargs("latency100")) u_mem.fixed_latency = 100;
    endtask

    task automatic check_reset_values(string when);
      reg_t regs[$];
      register_map(regs);
      foreach (regs[i])
        u_host.h.reg_expect(regs[i].addr, regs[i].reset, $sformatf("%s %s", regs[i].name, when));
      @(posedge clk);
      check_eq($sformatf("irq lines %s", when), irq, 0);
    endtask

    function automatic logic [15:0] random_undefined_addr();
      int page;
      int offset;
      page = random_range(0, 15);
      if (page >= 9) offset = 4 * random_range(0, 1023);
      else if (page == 0) begin
        case (random_range(
            0, 3
        ))
          0: offset = 4 * random_range(7, 63);
          1: offset = 12'h900 + 4 * random_range(0, 447);
          2: offset = 12'h100 * random_range(1, 8) + 4 * random_range(13, 15);
          default: offset = 12'h100 * random_range(1, 8) + 4 * random_range(24, 63);
        endcase
      end else begin
        offset = random_range(0, 1) ? 4 * random_range(14, 15) : 4 * random_range(24, 1023);
      end
      return 16'(page * TF_PAGE_BYTES + offset);
    endfunction

    // 1. Reset values and access types of every register
    task automatic test_reg_reset();
      reg_t regs[$];
      logic [31:0] value;
      logic [31:0] data;
      logic [31:0] status;
      logic [1:0] resp;
      int size_log2;

      check_reset_values("after reset");
      register_map(regs);

      // RO ignores writes, RW and WC (queue idle) read back their bits
      foreach (regs[i]) begin
        case (regs[i].access)
          RO: begin
            u_host.h.reg_write(regs[i].addr, $urandom, OKAY);
            u_host.h.reg_expect(regs[i].addr, regs[i].reset, {regs[i].name, " after a write"});
          end
          RW, WC: begin
            if (regs[i].name.substr(
                    regs[i].name.len() - 4, regs[i].name.len() - 1
                ) == "TAIL" || regs[i].name.substr(
                    regs[i].name.len() - 4, regs[i].name.len() - 1
                ) == "HEAD")
              continue;
            for (int n = 0; n < 3; n++) begin
              value = $urandom;
              if (regs[i].name.substr(regs[i].name.len() - 4, regs[i].name.len() - 1) == "SIZE")
                value = random_range(1, 12);
              u_host.h.reg_write(regs[i].addr, value, OKAY);
              u_host.h.reg_expect(regs[i].addr, value & regs[i].bits, {regs[i].name, " read-back"});
            end
          end
          default: ;
        endcase
      end

      // ring indices are masked to the ring size
      for (int q = 0; q < 8; q++) begin
        size_log2 = random_range(1, 12);
        u_host.h.reg_write(tenant_reg(q, TF_TQ_DESC_SIZE), size_log2, OKAY);
        u_host.h.reg_write(tenant_reg(q, TF_TQ_CPL_SIZE), size_log2, OKAY);
        value = $urandom;
        u_host.h.reg_write(tenant_reg(q, TF_TQ_DESC_TAIL), value, OKAY);
        u_host.h.reg_expect(tenant_reg(q, TF_TQ_DESC_TAIL), value & ((1 << size_log2) - 1),
                            $sformatf("queue %0d DESC_TAIL masked to %0d bits", q, size_log2));
        value = $urandom;
        u_host.h.reg_write(tenant_reg(q, TF_TQ_CPL_HEAD), value, OKAY);
        u_host.h.reg_expect(tenant_reg(q, TF_TQ_CPL_HEAD), value & ((1 << size_log2) - 1),
                            $sformatf("queue %0d CPL_HEAD masked to %0d bits", q, size_log2));
      end

      // Only the enable that follows a queue reset clears the ring pointers,
      // so CPL_HEAD keeps its value through the first enable after rst_n.
      // DESC_TAIL stays at DESC_HEAD to keep the ring empty.
      for (int q = 0; q < 8; q++) begin
        value = 32'(random_range(1, 4095));
        u_host.h.reg_write(tenant_reg(q, TF_TQ_DESC_SIZE), 12, OKAY);
        u_host.h.reg_write(tenant_reg(q, TF_TQ_DESC_TAIL), 0, OKAY);
        u_host.h.reg_write(tenant_reg(q, TF_TQ_CPL_SIZE), 12, OKAY);
        u_host.h.reg_write(tenant_reg(q, TF_TQ_CPL_HEAD), value, OKAY);
        u_host.h.reg_write(tenant_reg(q, TF_TQ_CTRL), 32'(1 << TF_QCTRL_ENABLE_BIT), OKAY);
        u_host.h.reg_expect(tenant_reg(q, TF_TQ_CPL_HEAD), value, $sformatf(
                            "queue %0d CPL_HEAD after the first enable", q));
        u_host.h.reg_write(tenant_reg(q, TF_TQ_CTRL), 0, OKAY);
      end

      // byte strobes
      for (int n = 0; n < 40; n++) begin
        reg_t r;
        logic [31:0] first;
        logic [31:0] second;
        logic [3:0] strb;
        do
        r = regs[random_range(0, regs.size()-1)];
        while (!(r.access == RW || r.access == WC) || r.name.substr(
            r.name.len() - 4, r.name.len() - 1
        ) == "SIZE" || r.name.substr(
            r.name.len() - 4, r.name.len() - 1
        ) == "TAIL" || r.name.substr(
            r.name.len() - 4, r.name.len() - 1
        ) == "HEAD");
        first  = $urandom;
        second = $urandom;
        strb   = 4'($urandom);
        u_host.h.reg_write(r.addr, first, OKAY);
        u_host.h.reg_write(r.addr, second, OKAY, strb);
        for (int b = 0; b < 4; b++) if (strb[b]) first[8*b+:8] = second[8*b+:8];
        u_host.h.reg_expect(r.addr, first & r.bits, $sformatf(
                            "%s after a write with strobes %04b", r.name, strb));
      end

      // undefined addresses read 0 with OKAY, writes to them are ignored
      for (int n = 0; n < 200; n++) begin
        logic [15:0] addr;
        addr = random_undefined_addr();
        u_host.h.reg_write(addr, $urandom, OKAY);
        u_axil.read(addr, data, resp);
        check_eq($sformatf("undefined 0x%04h read response", addr), resp, OKAY);
        check_eq($sformatf("undefined 0x%04h read data", addr), data, 0);
      end

      // W1C and the irq line, with done set by a drain of an idle queue
      for (int q = 0; q < 8; q++) begin
        u_host.h.reg_write(tenant_reg(q, TF_TQ_IRQ_ENABLE), 0, OKAY);
        u_host.irq_enable[q] = 0;
        u_host.h.reg_write(tenant_reg(q, TF_TQ_CTRL), 32'(1 << TF_QCTRL_DRAIN_BIT), OKAY);
        u_host.h.wait_status(q, TF_QSTAT_DRAIN_DONE_BIT, 1, status);
        u_host.h.reg_expect(tenant_reg(q, TF_TQ_IRQ_STATUS), 32'h4, $sformatf(
                            "queue %0d IRQ_STATUS after drain", q));
        @(posedge clk);
        check_eq($sformatf("queue %0d irq with done masked", q), irq[q], 0);
        u_host.h.set_irq_enable(q, 3'b100);
        repeat (2) @(posedge clk);
        check_eq($sformatf("queue %0d irq with done enabled", q), irq[q], 1);
        u_host.h.reg_write(tenant_reg(q, TF_TQ_IRQ_STATUS), 32'hFFFF_FFFB, OKAY);
        u_host.h.reg_expect(tenant_reg(q, TF_TQ_IRQ_STATUS), 32'h4, $sformatf(
                            "queue %0d IRQ_STATUS after clearing other bits", q));
        u_host.h.reg_write(tenant_reg(q, TF_TQ_IRQ_STATUS), 32'h4, OKAY);
        u_host.h.reg_expect(tenant_reg(q, TF_TQ_IRQ_STATUS), 0, $sformatf(
                            "queue %0d IRQ_STATUS after W1C", q));
        repeat (2) @(posedge clk);
        check_eq($sformatf("queue %0d irq after W1C", q), irq[q], 0);
        u_host.h.set_irq_enable(q, 3'b000);
      end
    endtask

    // Traffic helpers
    task automatic post_bad(int queue, int kind, bit may_drop = 0, int allowed_extra = 0);
      desc_t desc;
      desc = desc_bad(kind, u_host.h.new_tag(queue), u_host.layout_data(queue));
      if (!desc_is_bad(desc))
        fail($sformatf("testbench built a valid descriptor for '%s'", bad_kind_name(kind)));
      u_host.h.post(queue, desc, status_bit(TF_STATUS_BAD_DESCRIPTOR) | allowed_extra, may_drop);
    endtask

    // A valid job that stays in flight for a long time. Without a scheduler its input
    // lies outside the window. With one it is a K = 6,144 decode of whatever the
    // memory holds, about 10,000 cycles at the queue's cap of six iterations.
    task automatic post_waiting(int queue);
      desc_t desc;
      desc_fields_t fields;
      if (!u_host.dispatch_possible) begin
        fields = desc_decode(u_host.h.new_tag(queue), u_host.layout_window(queue) - 40'h10_0000);
      end else begin
        fields = desc_decode(u_host.h.new_tag(queue), u_host.layout_data(queue) + 40'h8_0000);
        fields.k = 6144;
        fields.f1 = 263;
        fields.f2 = 480;
        fields.format = TF_FORMAT_NATURAL;
      end
      desc = desc_pack(fields);
      if (desc_is_bad(desc)) fail("testbench built a bad descriptor for a waiting job");
      u_host.h.post(queue, desc, u_host.h.expected_mask(desc, TF_STATUS_OK));
    endtask

    task automatic post_bad_stream(int queue, int count, int first_kind = 0);
      int taken;
      for (int n = 0; n < count; n++) begin
        post_bad(queue, (first_kind + n) % BAD_KINDS);
        if (random_percent(30)) u_host.h.doorbell(queue);
        if (random_percent(20)) u_host.h.collect(queue, taken);
      end
      u_host.h.doorbell(queue);
    endtask

    task automatic wait_fetched(int queue, int head, int timeout = 50000);
      logic [31:0] value;
      int waited;
      waited = 0;
      forever begin
        u_host.h.reg_read(tenant_reg(queue, TF_TQ_DESC_HEAD), value);
        if (int'(value) == head) break;
        if (waited > timeout) begin
          fail($sformatf("queue %0d DESC_HEAD %0d, expected %0d", queue, value, head));
          break;
        end
        u_host.h.wait_cycles(20);
        waited += 20;
      end
    endtask

    // 2. Every validation rule, on four queues at once
    task automatic test_bad_descriptors();
      memory_random(30, 60);
      for (int q = 0; q < 4; q++) u_host.h.setup_queue(q, 4, 3);

      for (int q = 0; q < 4; q++) begin
        fork
          automatic int queue = q;
          begin
            post_bad_stream(queue, 2 * BAD_KINDS, 7 * queue);
            u_host.h.wait_completions(queue);
            u_host.h.expect_irq_status(queue, 3'b001, 3'b011);
          end
        join_none
      end
      wait fork;

      // valid jobs go last, where nothing can queue behind them
      for (int q = 1; q < 4; q += 2) begin
        for (int n = 0; n < 3; n++) post_waiting(q);
        u_host.h.doorbell(q);
        wait_fetched(q, u_host.desc_tail[q]);
        u_host.h.wait_completions(q);
        u_host.h.queue_reset(q);
      end
    endtask

    // 3. Completion ring of four entries that software does not read
    task automatic test_cpl_ring_full();
      int queue;
      int taken;
      int waited;
      logic [31:0] tail;
      logic [31:0] head;
      logic [31:0] value;
      memory_random(20, 30);
      queue = random_range(0, 7);
      u_host.h.setup_queue(queue, 4, 2);
      for (int n = 0; n < 12; n++) post_bad(queue, random_range(0, BAD_KINDS - 1));
      u_host.h.doorbell(queue);
      u_host.h.serve_irq(queue, value);
      check_eq("IRQ_STATUS completion bit", value[TF_IRQ_COMPLETION_BIT], 1);

      // three records fill the ring, then fetching must stop
      waited = 0;
      do begin
        u_host.h.wait_cycles(100);
        waited += 100;
        u_host.h.reg_read(tenant_reg(queue, TF_TQ_CPL_TAIL), tail);
      end while (tail != 3 && waited < 20000);
      u_host.h.wait_cycles(3000);
      u_host.h.reg_expect(tenant_reg(queue, TF_TQ_CPL_TAIL), 3, "CPL_TAIL with the ring full");
      u_host.h.reg_expect(tenant_reg(queue, TF_TQ_DESC_HEAD), 3, "DESC_HEAD with the ring full");
      u_host.h.queue_status(queue, value);
      check_eq("jobs in flight with the ring full", value[TF_QSTAT_INFLIGHT_LSB+:4], 0);

      // hand back one slot at a time
      waited = 0;
      while (u_host.h.outstanding(
          queue
      ) != 0 && waited < 100000) begin
        u_host.h.reg_read(tenant_reg(queue, TF_TQ_CPL_TAIL), tail);
        if (int'(tail) != u_host.cpl_head[queue]) begin
          u_host.h.take_record(queue, u_host.cpl_head[queue]);
          u_host.h.advance_head(queue);
          u_host.h.reg_write(tenant_reg(queue, TF_TQ_CPL_HEAD), u_host.cpl_head[queue]);
          u_host.h.wait_cycles(random_range(0, 200));
          u_host.h.reg_read(tenant_reg(queue, TF_TQ_DESC_HEAD), head);
          u_host.h.reg_read(tenant_reg(queue, TF_TQ_CPL_TAIL), tail);
          check(int'(head) - u_host.completed[queue] <= 3, $sformatf(
                "fetch ran ahead of the completion ring: DESC_HEAD %0d with %0d records read",
                head,
                u_host.completed[queue]
                ));
        end else begin
          u_host.h.wait_cycles(50);
          waited += 50;
        end
      end
      u_host.h.wait_completions(queue);
      check_eq("records taken from the small ring", u_host.completed[queue], 12);
    endtask

    // 4. Rings outside the window put the queue in error
    task automatic expect_queue_error(int queue, int cause);
      logic [31:0] status;
      u_host.h.wait_status(queue, TF_QSTAT_ERROR_BIT, 1, status);
      check_eq($sformatf("queue %0d error cause", queue), status[TF_QSTAT_CAUSE_LSB+:2], cause);
      u_host.h.expect_irq_status(queue, 3'b010, 3'b010);
      u_host.h.check_irq_line(queue);
    endtask

    task automatic test_ring_outside_window();
      logic [39:0] window;
      logic [31:0] value;
      logic [31:0] status;
      memory_random(20, 30);

      // descriptor ring below the window
      window = u_host.layout_window(0);
      u_host.h.program_window(0, window, window + 40'h10_0000, u_host.layout_harq(0),
                              u_host.layout_harq(0) + 40'h10_0000);
      u_host.h.program_rings(0, window - 40'h1000, 4, window + 40'h4_0000, 4);
      u_host.h.set_irq_enable(0, 3'b111);
      u_host.h.enable_queue(0);
      for (int n = 0; n < 3; n++) post_bad(0, n);
      u_host.h.doorbell(0);
      expect_queue_error(0, TF_QERR_DESC_RING);
      u_host.h.reg_expect(tenant_reg(0, TF_TQ_DESC_HEAD), 0, "DESC_HEAD of a ring outside");
      u_host.h.reg_expect(tenant_reg(0, TF_TQ_CPL_TAIL), 0, "CPL_TAIL of a ring outside");

      // descriptor ring running past the window limit
      window = u_host.layout_window(1);
      u_host.h.program_window(1, window, window + 40'h1_0000, u_host.layout_harq(1),
                              u_host.layout_harq(1) + 40'h10_0000);
      u_host.h.program_rings(1, window + 40'h1_0000 - 40'h100, 4, window + 40'h8000, 4);
      u_host.h.set_irq_enable(1, 3'b111);
      u_host.h.enable_queue(1);
      for (int n = 0; n < 6; n++) post_bad(1, n, n < 4);
      u_host.h.doorbell(1);
      expect_queue_error(1, TF_QERR_DESC_RING);

      // completion ring above the window
      window = u_host.layout_window(2);
      u_host.h.program_window(2, window, window + 40'h10_0000, u_host.layout_harq(2),
                              u_host.layout_harq(2) + 40'h10_0000);
      u_host.h.program_rings(2, window, 4, window + 40'h10_0000, 4);
      u_host.h.set_irq_enable(2, 3'b111);
      u_host.h.enable_queue(2);
      for (int n = 0; n < 3; n++) post_bad(2, n + 5, 1);
      u_host.h.doorbell(2);
      expect_queue_error(2, TF_QERR_CPL_RING);
      u_host.h.wait_cycles(2000);
      u_host.h.reg_expect(tenant_reg(2, TF_TQ_CPL_TAIL), 0, "CPL_TAIL of a ring outside");

      // no window at all
      u_host.h.program_rings(3, u_host.layout_window(3), 4, u_host.layout_cpl_ring(3), 4);
      u_host.h.set_irq_enable(3, 3'b010);
      u_host.h.enable_queue(3);
      post_bad(3, 0);
      u_host.h.doorbell(3);
      expect_queue_error(3, TF_QERR_DESC_RING);

      // a queue in error fetches nothing more
      for (int q = 0; q < 4; q++) begin
        int taken;
        u_host.h.collect(q, taken);
        u_host.h.reg_read(tenant_reg(q, TF_TQ_DESC_HEAD), value);
        post_bad(q, 1, 1);
        u_host.h.doorbell(q);
        u_host.h.wait_cycles(1000);
        u_host.h.reg_expect(tenant_reg(q, TF_TQ_DESC_HEAD), value, $sformatf(
                            "queue %0d DESC_HEAD while in error", q));
      end

      // only a queue reset leaves the error state
      for (int q = 0; q < 4; q++) begin
        u_host.h.queue_reset(q);
        u_host.h.queue_status(q, status);
        check_eq($sformatf("queue %0d error after reset", q), status[TF_QSTAT_ERROR_BIT], 0);
        check_eq($sformatf("queue %0d cause after reset", q), status[TF_QSTAT_CAUSE_LSB+:2], 0);
        u_host.h.expect_irq_status(q, 3'b000, 3'b010);
      end

      // the same queues work once their rings are inside
      for (int q = 0; q < 4; q++) begin
        u_host.h.setup_queue(q, 4, 4);
        for (int n = 0; n < 4; n++) post_bad(q, 10 + n);
        u_host.h.doorbell(q);
      end
      for (int q = 0; q < 4; q++) u_host.h.wait_completions(q);
    endtask

    // 5. Window and ring registers refuse writes while the queue is busy
    task automatic window_write_all(int queue, logic [1:0] expected_resp, string when);
      logic [31:0] previous[8];
      logic [31:0] value;
      for (int n = 0; n < 8; n++) u_host.h.reg_read(priv_queue_reg(queue, 8'(4 * n)), previous[n]);
      for (int n = 0; n < 8; n++) begin
        value = $urandom;
        if (n % 2 == 1) value = value & 32'hFF;
        else value = value & 32'hFFFF_FFE0;
        if (value == previous[n]) value = value ^ 32'h20;
        u_host.h.write_window_reg(queue, 8'(4 * n), value, expected_resp);
        u_host.h.reg_expect(priv_queue_reg(queue, 8'(4 * n)),
                            expected_resp == OKAY ? value : previous[n], $sformatf(
                            "queue %0d window register %0d %s", queue, n, when));
      end
    endtask

    task automatic ring_write_all(int queue, logic [1:0] expected_resp, string when);
      logic [31:0] bits[6] = '{32'hFFFF_FFC0, 32'hFF, 32'hF, 32'hFFFF_FFE0, 32'hFF, 32'hF};
      logic [31:0] previous;
      logic [31:0] value;
      foreach (RING_REGS[n]) begin
        u_host.h.reg_read(tenant_reg(queue, RING_REGS[n]), previous);
        value = (bits[n] == 32'hF) ? random_range(1, 12) : ($urandom & bits[n]);
        if (value == previous) value = (bits[n] == 32'hF) ? (previous % 12) + 1 : value ^ 32'h40;
        u_host.h.reg_write(tenant_reg(queue, RING_REGS[n]), value, expected_resp);
        u_host.h.reg_expect(tenant_reg(queue, RING_REGS[n]), expected_resp == OKAY ? value : previous,
                            $sformatf("queue %0d ring register 0x%03h %s", queue, RING_REGS[n], when
                            ));
        // put the ring back where the host expects it
        if (expected_resp == OKAY)
          u_host.h.reg_write(tenant_reg(queue, RING_REGS[n]), previous, OKAY);
      end
    endtask

    task automatic test_window_write_busy();
      int queue;
      logic [31:0] status;
      memory_random(20, 30);
      queue = random_range(0, 7);

      // disabled and idle: accepted
      window_write_all(queue, OKAY, "while disabled and idle");
      u_host.h.setup_queue(queue, 4, 4);

      // enabled and idle: refused
      window_write_all(queue, SLVERR, "while enabled");
      ring_write_all(queue, SLVERR, "while enabled");

      // disabled with a job in flight: window and rings refused
      post_waiting(queue);
      u_host.h.doorbell(queue);
      wait_fetched(queue, 1);
      u_host.h.reg_write(tenant_reg(queue, TF_TQ_CTRL), 0, OKAY);
      u_host.h.queue_status(queue, status);
      check_eq("enabled after clearing enable", status[TF_QSTAT_ENABLED_BIT], 0);
      check_eq("idle with a job in flight", status[TF_QSTAT_IDLE_BIT], 0);
      check_eq("jobs in flight", status[TF_QSTAT_INFLIGHT_LSB+:4], 1);
      window_write_all(queue, SLVERR, "with a job in flight");
      ring_write_all(queue, SLVERR, "while disabled with a job in flight");

      // after the job is gone: accepted again
      u_host.h.queue_reset(queue);
      u_host.h.queue_status(queue, status);
      check_eq("idle after reset", status[TF_QSTAT_IDLE_BIT], 1);
      window_write_all(queue, OKAY, "after reset");
      ring_write_all(queue, OKAY, "after reset");
      u_host.h.program_window(queue, u_host.layout_window(queue), u_host.layout_window(queue
                              ) + LAYOUT_SPAN, u_host.layout_harq(queue), u_host.layout_harq(queue
                              ) + LAYOUT_SPAN);
    endtask

    // Ring registers refuse writes from a disable until the queue is idle, and the
    // jobs in flight write their records to the old completion ring
    task automatic test_ring_write_busy();
      logic [31:0] moved[6];
      logic [31:0] previous[6];
      logic [31:0] value;
      logic [31:0] status;
      logic [39:0] desc_ring;
      logic [39:0] cpl_ring;
      int queue;
      int taken;
      int strays;
      int marks;
      memory_random(20, 30);
      queue = random_range(0, 7);
      u_host.h.setup_queue(queue, 4, 4);

      // new places inside the window, so that a record sent there would not be refused
      desc_ring = u_host.layout_window(queue) + 40'h8_0000;
      cpl_ring = u_host.layout_window(queue) + 40'hC_0000;
      moved = '{desc_ring[31:0], 32'(desc_ring[39:32]), 5, cpl_ring[31:0], 32'(cpl_ring[39:32]), 5};

      post_waiting(queue);
      post_waiting(queue);
      u_host.h.doorbell(queue);
      wait_fetched(queue, 2);
      u_host.h.reg_write(tenant_reg(queue, TF_TQ_CTRL), 0, OKAY);

      // disabled with jobs in flight: refused and unchanged, and put back if taken
      foreach (RING_REGS[n]) begin
        u_host.h.reg_read(tenant_reg(queue, RING_REGS[n]), previous[n]);
        u_host.h.reg_write(tenant_reg(queue, RING_REGS[n]), moved[n], SLVERR);
        u_host.h.reg_read(tenant_reg(queue, RING_REGS[n]), value);
        check_eq($sformatf("queue %0d ring register 0x%03h after a write with jobs in flight",
                           queue, RING_REGS[n]), value, previous[n]);
        if (value != previous[n]) u_host.h.reg_write(tenant_reg(queue, RING_REGS[n]), previous[n]);
      end
      u_host.h.queue_status(queue, status);
      check(!status[TF_QSTAT_IDLE_BIT] && status[TF_QSTAT_INFLIGHT_LSB+:4] != 0, $sformatf(
            "queue %0d idle before the last ring write (QSTATUS 0x%08h), so the refusal was not exercised",
            queue, status));

      // idle: the records are in the old ring, and the writes are taken
      u_host.h.wait_status(queue, TF_QSTAT_IDLE_BIT, 1, status, 60000);
      u_host.h.collect(queue, taken);
      check_eq($sformatf("queue %0d records in the old ring", queue), taken, 2);
      check_eq($sformatf("queue %0d jobs without a record", queue), u_host.h.outstanding(queue), 0);
      strays = 0;
      foreach (u_decode.write_log[i])
      if (u_decode.write_log[i].addr >= cpl_ring && u_decode.write_log[i].addr < cpl_ring + 40'h400)
        strays++;
      check_eq($sformatf("queue %0d writes to the refused completion ring", queue), strays, 0);
      u_host.h.program_rings(queue, desc_ring, 5, cpl_ring, 5);
      foreach (RING_REGS[n])
        u_host.h.reg_expect(tenant_reg(queue, RING_REGS[n]), moved[n], $sformatf(
                            "queue %0d ring register 0x%03h written while idle", queue, RING_REGS[n]));

      // the next job uses the new rings, after a reset that lets the enable clear the pointers
      marks = u_decode.write_log.size();
      u_host.h.queue_reset(queue);
      u_host.h.enable_queue(queue);
      post_waiting(queue);
      u_host.h.doorbell(queue);
      u_host.h.wait_completions(queue, 40000);
      strays = 0;
      for (int i = marks; i < u_decode.write_log.size(); i++)
      if (u_decode.write_log[i].addr >= u_host.layout_cpl_ring(queue) &&
          u_decode.write_log[i].addr < u_host.layout_cpl_ring(queue) + 40'h200)
        strays++;
      check_eq($sformatf("queue %0d writes to the old completion ring after the move", queue),
               strays, 0);
    endtask

    // 6. Queue reset beside running queues, and drain
    task automatic test_drain_and_reset();
      int queue_a;
      int queue_b;
      int queue_c;
      int queue_d;
      int taken;
      logic [31:0] status;
      memory_random(25, 40);
      queue_a = random_range(0, 7);
      queue_b = (queue_a + 1) % 8;
      queue_c = (queue_a + 3) % 8;
      queue_d = (queue_a + 5) % 8;

      // queue A: three waiting jobs fill its small completion ring, three more unfetched
      u_host.h.setup_queue(queue_a, 4, 2);
      u_host.h.setup_queue(queue_b, 4, 3);
      u_host.h.setup_queue(queue_c, 5, 4);
      for (int n = 0; n < 6; n++) post_waiting(queue_a);
      u_host.h.doorbell(queue_a);
      wait_fetched(queue_a, 3);

      fork
        begin
          post_bad_stream(queue_b, 60, 3);
          u_host.h.wait_completions(queue_b);
        end
        begin
          post_bad_stream(queue_c, 60, 11);
          u_host.h.wait_completions(queue_c);
        end
        begin
          u_host.h.wait_cycles(random_range(200, 2000));
          u_host.h.queue_status(queue_a, status);
          check_eq("queue A jobs in flight", status[TF_QSTAT_INFLIGHT_LSB+:4], 3);

          // drain waits for the jobs in flight, which are far from their end
          u_host.h.reg_write(tenant_reg(queue_a, TF_TQ_CTRL), 32'(1 << TF_QCTRL_DRAIN_BIT), OKAY);
          u_host.h.wait_cycles(300);
          u_host.h.queue_status(queue_a, status);
          check_eq("queue A enabled after drain", status[TF_QSTAT_ENABLED_BIT], 0);
          check_eq("queue A drain done with jobs in flight", status[TF_QSTAT_DRAIN_DONE_BIT], 0);
          u_host.h.expect_irq_status(queue_a, 3'b000, 3'b100);
          u_host.h.queue_reset(queue_a);
          check_eq("queue A records", u_host.completed[queue_a], 3);

          // pointers keep their final values until enable is written
          u_host.h.wait_cycles(500);
          u_host.h.reg_expect(tenant_reg(queue_a, TF_TQ_DESC_HEAD), 3,
                              "queue A DESC_HEAD after reset");
          u_host.h.reg_expect(tenant_reg(queue_a, TF_TQ_CPL_TAIL), 3,
                              "queue A CPL_TAIL after reset");
          u_host.h.reg_expect(tenant_reg(queue_a, TF_TQ_DESC_TAIL), 6,
                              "queue A DESC_TAIL after reset");
          u_host.h.enable_queue(queue_a);
          u_host.h.reg_expect(tenant_reg(queue_a, TF_TQ_DESC_HEAD), 0,
                              "queue A DESC_HEAD on enable");
          u_host.h.reg_expect(tenant_reg(queue_a, TF_TQ_DESC_TAIL), 0,
                              "queue A DESC_TAIL on enable");
          u_host.h.reg_expect(tenant_reg(queue_a, TF_TQ_CPL_TAIL), 0, "queue A CPL_TAIL on enable");
          u_host.h.reg_expect(tenant_reg(queue_a, TF_TQ_CPL_HEAD), 0, "queue A CPL_HEAD on enable");

          // records start again at slot 0 with phase 1
          for (int n = 0; n < 5; n++) post_bad(queue_a, 2 * n);
          u_host.h.doorbell(queue_a);
          u_host.h.wait_completions(queue_a);
        end
      join

      // a disabled queue fetches nothing and reports nothing
      u_host.h.setup_queue(queue_d, 4, 4);
      u_host.h.reg_write(tenant_reg(queue_d, TF_TQ_CTRL), 0, OKAY);
      for (int n = 0; n < 3; n++) post_bad(queue_d, n);
      u_host.h.doorbell(queue_d);
      u_host.h.wait_cycles(1000);
      u_host.h.reg_expect(tenant_reg(queue_d, TF_TQ_DESC_HEAD), 0, "DESC_HEAD of a disabled queue");
      u_host.h.reg_expect(tenant_reg(queue_d, TF_TQ_CPL_TAIL), 0, "CPL_TAIL of a disabled queue");
      u_host.h.reg_expect(tenant_reg(queue_d, TF_TQ_STATUS), 32'h10, "QSTATUS of a disabled queue",
                          32'h000F_033F);
      u_host.h.expect_irq_status(queue_d, 3'b000);
      u_host.h.queue_reset(queue_d);

      // drain with nothing in flight
      u_host.h.setup_queue(queue_d, 4, 4);
      u_host.h.drain(queue_d);
      u_host.h.expect_irq_status(queue_d, 3'b100);
      u_host.h.drain(queue_b);
      u_host.h.expect_irq_status(queue_b, 3'b100, 3'b100);
      u_host.h.collect(queue_b, taken);
      check_eq("records after drain", taken, 0);
    endtask

    // 7. rst_n in the middle of traffic
    task automatic test_global_reset();
      logic [31:0] data;
      logic [1:0] read_resp;
      logic [1:0] write_resp;
      bit read_answered;
      bit write_answered;
      longint released;
      memory_random(25, 60);
      for (int q = 0; q < 3; q++) u_host.h.setup_queue(q, 5, 4);
      post_waiting(0);
      for (int q = 0; q < 3; q++) begin
        for (int n = 0; n < 20; n++) post_bad(q, (n + q) % BAD_KINDS);
        u_host.h.doorbell(q);
      end

      // reset with bursts and a register read outstanding
      u_host.h.wait_cycles(random_range(50, 400));
      fork
        u_axil.read_raw(TF_REG_ID, data, read_resp, read_answered);
        begin
          repeat (2) @(posedge clk);
          tf_tb_top.assert_reset();
        end
      join
      u_host.forget_all();
      repeat (random_range(2, 10)) @(posedge clk);

      // a read and a write offered in the first cycle after the release
      tf_tb_top.release_reset();
      released = u_axil.cycle;
      fork
        u_axil.read_raw(TF_REG_ID, data, read_resp, read_answered);
        u_axil.write_raw(TF_REG_DRR_QUANTUM, 32'h1234, 4'hF, write_resp, write_answered);
      join
      check(read_answered && write_answered, "accesses offered at the release were not answered");
      check_eq("ID read at the release", data, TF_ID_VALUE);
      check_eq("ID read response", read_resp, OKAY);
      check_eq("DRR_QUANTUM write response", write_resp, OKAY);
      check(u_axil.last_read_accept > released + 2 && u_axil.last_write_accept > released + 2,
            "access accepted within two cycles of the release");
      u_host.h.reg_expect(TF_REG_DRR_QUANTUM, 32'h1234, "DRR_QUANTUM written at the release");
      u_host.h.reg_write(TF_REG_DRR_QUANTUM, 64, OKAY);
      check_reset_values("after rst_n in traffic");

      // new traffic on another queue
      u_host.h.setup_queue(5, 4, 3);
      for (int n = 0; n < BAD_KINDS; n++) post_bad(5, n);
      u_host.h.doorbell(5);
      u_host.h.wait_completions(5);
    endtask

    // 8. CTRL soft reset in the middle of traffic
    task automatic test_soft_reset();
      logic [31:0] status;
      int taken;
      int waited;
      memory_random(20, 40);
      u_mem.fixed_latency = 100;
      for (int q = 0; q < 4; q++) u_host.h.setup_queue(q, 5, 5);

      // waiting jobs on queues 0 and 1, bad ones streaming on 2 and 3
      for (int n = 0; n < 4; n++) post_waiting(0);
      for (int n = 0; n < 2; n++) post_waiting(1);
      u_host.h.doorbell(0);
      u_host.h.doorbell(1);
      wait_fetched(0, 4);
      wait_fetched(1, 2);
      for (int q = 2; q < 4; q++) begin
        for (int n = 0; n < 25; n++)
        post_bad(q, (n * 3 + q) % BAD_KINDS, 1, status_bit(TF_STATUS_ABORTED));
        u_host.h.doorbell(q);
      end
      u_host.h.wait_cycles(random_range(100, 600));

      // every fetched job ends once, then every register is back at reset
      for (int q = 0; q < 4; q++) u_host.h.allow_status(q, TF_STATUS_ABORTED);
      u_host.h.reg_write(TF_REG_CTRL, 1, OKAY);
      u_host.h.reg_write(TF_REG_DRR_QUANTUM, 32'h55, SLVERR);
      u_host.h.reg_expect(TF_REG_STATUS, 1, "STATUS during soft reset");
      waited = 0;
      do begin
        u_host.h.wait_cycles(20);
        waited += 20;
        u_host.h.reg_read(TF_REG_STATUS, status);
      end while (status[0] && waited < 100000);
      check_eq("soft reset busy", status[0], 0);

      for (int q = 0; q < 4; q++) begin
        u_host.h.collect_by_phase(q, taken);
        u_host.h.forget_queue(q, "fetched before the soft reset but never completed");
      end
      u_mem.fixed_latency = 0;
      u_host.forget_all();
      check_reset_values("after soft reset");

      // traffic again
      u_host.h.setup_queue(2, 4, 3);
      for (int n = 0; n < BAD_KINDS; n++) post_bad(2, n);
      u_host.h.doorbell(2);
      u_host.h.wait_completions(2);
    endtask

    // 9. A read and a write of one register in the same cycle
    task automatic test_same_cycle_rw();
      reg_t regs[$];
      reg_t r;
      logic [31:0] old_value;
      logic [31:0] new_value;
      logic [31:0] data;
      logic [31:0] status;
      logic [1:0] read_resp;
      logic [1:0] write_resp;
      bit read_answered;
      bit write_answered;
      register_map(regs);
      for (int n = 0; n < 60; n++) begin
        do
        r = regs[random_range(0, regs.size()-1)];
        while (!(r.access == RW || r.access == WC) || r.name.substr(
            r.name.len() - 4, r.name.len() - 1
        ) == "SIZE" || r.name.substr(
            r.name.len() - 4, r.name.len() - 1
        ) == "TAIL" || r.name.substr(
            r.name.len() - 4, r.name.len() - 1
        ) == "HEAD");
        old_value = $urandom;
        new_value = $urandom;
        u_host.h.reg_write(r.addr, old_value, OKAY);
        @(posedge clk);
        fork
          u_axil.read_raw(r.addr, data, read_resp, read_answered);
          u_axil.write_raw(r.addr, new_value, 4'hF, write_resp, write_answered);
        join
        check(read_answered && write_answered, "same-cycle accesses not answered");
        check_eq($sformatf("%s read beside a write", r.name), data, old_value & r.bits);
        u_host.h.reg_expect(r.addr, new_value, {r.name, " after the write"}, r.bits);
        if (u_axil.debug && u_axil.last_read_accept != u_axil.last_write_accept)
          $display(
              "note: %s read accepted in cycle %0d, write in cycle %0d",
              r.name,
              u_axil.last_read_accept,
              u_axil.last_write_accept
          );
      end

      // W1C beside a read
      u_host.h.reg_write(tenant_reg(4, TF_TQ_CTRL), 32'(1 << TF_QCTRL_DRAIN_BIT), OKAY);
      u_host.h.wait_status(4, TF_QSTAT_DRAIN_DONE_BIT, 1, status);
      @(posedge clk);
      fork
        u_axil.read_raw(tenant_reg(4, TF_TQ_IRQ_STATUS), data, read_resp, read_answered);
        u_axil.write_raw(tenant_reg(4, TF_TQ_IRQ_STATUS), 32'h4, 4'hF, write_resp, write_answered);
      join
      check_eq("IRQ_STATUS read beside its W1C", data, 32'h4);
      u_host.h.reg_expect(tenant_reg(4, TF_TQ_IRQ_STATUS), 0, "IRQ_STATUS after the W1C");
    endtask

    // 10. Error responses on a descriptor fetch and on a completion write
    task automatic test_bus_error();
      logic [31:0] status;
      int taken;
      memory_random(20, 30);
      u_host.h.setup_queue(0, 4, 4);
      u_host.h.setup_queue(1, 4, 4);
      u_mem.add_error(u_host.layout_desc_ring(0), u_host.layout_desc_ring(0) + 40'h400,
                      TF_AXI_RESP_SLVERR);
      u_mem.add_error(u_host.layout_cpl_ring(1), u_host.layout_cpl_ring(1) + 40'h200,
                      TF_AXI_RESP_DECERR);

      for (int n = 0; n < 3; n++) begin
        post_bad(0, n, 1, status_bit(TF_STATUS_ABORTED));
        post_bad(1, n, 1);
      end
      u_host.h.doorbell(0);
      u_host.h.doorbell(1);
      expect_queue_error(0, TF_QERR_BUS);
      expect_queue_error(1, TF_QERR_BUS);
      u_host.h.collect(0, taken);
      check_eq("records of a queue whose fetch failed", taken, 0);

      // back to normal after a queue reset
      u_mem.clear_errors();
      for (int q = 0; q < 2; q++) begin
        u_host.h.queue_reset(q);
        u_host.h.queue_status(q, status);
        check_eq($sformatf("queue %0d error after reset", q), status[TF_QSTAT_ERROR_BIT], 0);
        u_host.h.enable_queue(q);
        for (int n = 0; n < 6; n++) post_bad(q, 12 + n);
        u_host.h.doorbell(q);
      end
      for (int q = 0; q < 2; q++) u_host.h.wait_completions(q);
    endtask

    // Queue reset while a descriptor read of the queue is in flight. With reads
    // answered after 100 cycles, a reset written a few cycles after the read
    // request reaches tf_qm before the descriptor does.
    task automatic test_queue_reset_fetch();
      int first;
      int queue;
      longint requests;
      int waited;
      memory_random(0, 40);
      u_mem.fixed_latency = 100;
      first = random_range(0, 7);
      for (int round = 0; round < 6; round++) begin
        queue = (first + round) % 8;
        u_host.h.setup_queue(queue, 4, 4);
        for (int n = 0; n < 5; n++) post_bad(queue, (round + n) % BAD_KINDS);
        requests = fetch_requests[queue];
        u_host.h.doorbell(queue);
        waited = 0;
        while (fetch_requests[queue] == requests && waited < 20000) begin
          @(posedge clk);
          waited++;
        end
        check(fetch_requests[queue] != requests,
              $sformatf("queue %0d fetched nothing after its doorbell", queue));
        u_host.h.wait_cycles(random_range(0, 40));
        u_host.h.queue_reset(queue);

        // the queue works again after its enable
        u_host.h.enable_queue(queue);
        for (int n = 0; n < 3; n++) post_bad(queue, (round + n + 5) % BAD_KINDS);
        u_host.h.doorbell(queue);
        u_host.h.wait_completions(queue);
      end
    endtask

    // QCTRL enable written around the cycle in which a drain finishes.
    // Each attempt drains queue 0 while one K = 6,144 job decodes. Memory
    // answers after exactly 30 cycles and nothing else runs, so the drain ends
    // a fixed number of cycles after the job's completion record is issued. A
    // first attempt measures that distance from the irq line, which rises two
    // cycles after the drain's end with only IRQ_STATUS bit 2 enabled. The
    // enable is then written from three cycles before the end to three after
    // it, and every job is checked against the model.
    localparam int DRAIN_QUEUE = 0;
    localparam int DRAIN_OFFSET_MAX = 3;
    localparam int CALIBRATION_DELAY = 400;

    int drain_jobs[$];
    longint record_to_end;
    longint wake_to_apply;
    int enables_at_end;
    int enables_before_end;
    int enables_after_end;

    task automatic post_drain_job();
      int entry;
      if (drain_jobs.size() == 0) begin
        fail("the job file ran out of jobs for queue 0");
        return;
      end
      entry = drain_jobs.pop_front();
      u_corner.c.post_entry(entry, 0, 0);
      u_host.h.doorbell(DRAIN_QUEUE);
    endtask

    task automatic wait_in_flight(int jobs);
      logic [31:0] status;
      int waited = 0;
      do begin
        u_host.h.queue_status(DRAIN_QUEUE, status);
        if (int'(status[TF_QSTAT_INFLIGHT_LSB+:4]) == jobs) break;
        u_host.h.wait_cycles(20);
        waited += 20;
      end while (waited < 100000);
      check_eq("queue 0 jobs in flight before the drain", status[TF_QSTAT_INFLIGHT_LSB+:4], jobs);
    endtask

    // One drain with the enable written delay cycles after the record's AW
    // handshake, and well after the drain's end when calibrating
    task automatic drain_then_enable(int attempt, longint delay, bit calibrate);
      logic [31:0] status;
      logic [31:0] control;
      logic [31:0] pending;
      longint drain_written;
      longint applied;
      longint ended;
      longint waited;
      bit drain_ended;

      post_drain_job();
      wait_in_flight(1);
      record_armed = 1;
      u_host.h.reg_write(tenant_reg(DRAIN_QUEUE, TF_TQ_CTRL), 32'(1 << TF_QCTRL_DRAIN_BIT), OKAY);
      drain_written = write_applied_at;
      waited = 0;
      while (record_armed && waited < 200000) begin
        @(posedge clk);
        waited++;
      end
      check(!record_armed, "queue 0 wrote no completion record during the drain");
      repeat (delay) @(posedge clk);
      u_host.h.reg_write(tenant_reg(DRAIN_QUEUE, TF_TQ_CTRL), 32'(1 << TF_QCTRL_ENABLE_BIT), OKAY);
      applied = write_applied_at;
      if (calibrate) begin
        check(irq_rose_at[DRAIN_QUEUE] > drain_written && irq_rose_at[DRAIN_QUEUE] < applied,
              "drain of queue 0 did not finish before the calibrating enable");
        record_to_end = irq_rose_at[DRAIN_QUEUE] - 2 - record_aw_at;
        wake_to_apply = applied - record_aw_at - delay;
      end
      u_host.h.wait_cycles(100);

      // the enable holds in every case, and cancels a drain that has not ended
      u_host.h.queue_status(DRAIN_QUEUE, status);
      u_host.h.reg_read(tenant_reg(DRAIN_QUEUE, TF_TQ_CTRL), control);
      u_host.h.reg_read(tenant_reg(DRAIN_QUEUE, TF_TQ_IRQ_STATUS), pending);
      check_eq($sformatf("attempt %0d queue 0 enabled", attempt), status[TF_QSTAT_ENABLED_BIT], 1);
      check_eq($sformatf("attempt %0d queue 0 drain done", attempt),
               status[TF_QSTAT_DRAIN_DONE_BIT], 0);
      check_eq($sformatf("attempt %0d QCTRL", attempt), control[2:0], 3'b001);
      drain_ended = irq_rose_at[DRAIN_QUEUE] > drain_written;
      check_eq($sformatf("attempt %0d irq against IRQ_STATUS bit 2", attempt), drain_ended,
               pending[2]);
      if (applied <= record_b_at)
        check(!pending[2], $sformatf(
              "attempt %0d: drain ended although the enable came before the record's response",
              attempt));

      if (pending[2]) begin
        ended = irq_rose_at[DRAIN_QUEUE] - 2;
        check(ended <= applied, $sformatf(
              "attempt %0d: drain ended in cycle %0d, after the enable of cycle %0d", attempt,
              ended, applied));
        if (ended == applied) enables_at_end++;
        else enables_after_end++;
        $display("[%0d] attempt %0d: record issued in cycle %0d, answered in %0d, drain ended in %0d, enable in %0d",
                 tf_tb_top.cycle, attempt, record_aw_at, record_b_at, ended, applied);

        // the irq line follows IRQ_STATUS two cycles after the write
        u_host.h.reg_write(tenant_reg(DRAIN_QUEUE, TF_TQ_IRQ_STATUS), pending & 32'h7, OKAY);
        u_host.h.wait_cycles(4);
        check_eq($sformatf("attempt %0d irq fall after the IRQ_STATUS write", attempt),
                 irq_fell_at[DRAIN_QUEUE] - write_applied_at, 2);
      end else begin
        enables_before_end++;
        $display("[%0d] attempt %0d: record issued in cycle %0d, answered in %0d, enable in %0d cancelled the drain",
                 tf_tb_top.cycle, attempt, record_aw_at, record_b_at, applied);
        if (pending != 0) u_host.h.reg_write(tenant_reg(DRAIN_QUEUE, TF_TQ_IRQ_STATUS), pending);
      end
      u_host.h.expect_irq_status(DRAIN_QUEUE, 3'b000, 3'b100);

      // the drained job completes against the model
      u_host.h.wait_completions(DRAIN_QUEUE);
      u_decode.d.check_taken();
    endtask

    task automatic test_enable_at_drain_end();
      int attempt;
      u_corner.c.load_jobs();
      u_decode.d.memory(30, 30, 0);
      u_decode.d.setup(DRAIN_QUEUE);
      u_host.h.set_irq_enable(DRAIN_QUEUE, 3'b100);
      foreach (u_decode.entries[i])
      if (!u_decode.entries[i].wait_only && u_decode.entries[i].queue == DRAIN_QUEUE)
        drain_jobs.push_back(i);

      drain_then_enable(0, CALIBRATION_DELAY, 1);
      $display("drain ends %0d cycles after the record's AW, an enable applies %0d cycles after its call",
               record_to_end, wake_to_apply);
      attempt = 1;
      for (int offset = -DRAIN_OFFSET_MAX; offset <= DRAIN_OFFSET_MAX; offset++) begin
        longint delay;
        delay = record_to_end + offset - wake_to_apply;
        check(delay >= 0, $sformatf("enable for offset %0d would have to come before the record",
                                    offset));
        if (delay < 0) delay = 0;
        drain_then_enable(attempt, delay, 0);
        attempt++;
      end

      // a job after the last enable
      post_drain_job();
      u_host.h.wait_completions(DRAIN_QUEUE);
      u_decode.d.check_taken();
      $display("enable before the drain's end %0d times, in its cycle %0d times, after it %0d times",
               enables_before_end, enables_at_end, enables_after_end);
      check(enables_at_end != 0, "no enable was applied in the cycle a drain finished");
      check(enables_before_end != 0, "no enable was applied before a drain finished");
      check_eq("jobs checked against the model", u_decode.d.jobs_checked, 2 * DRAIN_OFFSET_MAX + 3);
    endtask

  endclass

  tests_c t = new;

endmodule
