// Host software model of the queues, rings and interrupts
module tf_tb_host (
    input       clk,
    input       rst_n,
    input [7:0] irq
);

  import tf_tb_pkg::*;

  // Host view of each queue
  logic [39:0] window_base[8];
  logic [39:0] window_limit[8];
  logic [39:0] harq_base[8];
  logic [39:0] harq_limit[8];
  logic [39:0] desc_base[8];
  int desc_log2[8];
  int desc_tail[8];
  int desc_head_seen[8];
  logic [39:0] cpl_base[8];
  int cpl_log2[8];
  int cpl_head[8];
  bit cpl_phase[8];
  logic [2:0] irq_enable[8];
  int completed[8];
  int tag_sequence;

  // low for a top built without a scheduler (+no_scheduler)
  bit dispatch_possible;

  bit debug = $test$plusargs("host_debug");

  // Completion scoreboard, keyed by the unique tag of each descriptor
  typedef struct {
    int queue;
    int index;
    logic [31:0] tag;
    int allowed;
    bit may_drop;
    longint posted;
  } pending_t;
  pending_t pending[logic [31:0]];
  bit finished_tags[logic [31:0]];
  logic [31:0] posted_tags[8][$];

  // records in the order software took them
  record_t taken[$];
  longint taken_at[$];

  logic [7:0] file_bytes[262144];

  initial begin
    dispatch_possible = !$test$plusargs("no_scheduler");
    forget_all();
  end

  // Standard layout of queue q, everything below 40 bits
  function automatic logic [39:0] layout_window(int queue);
    return {8'(queue + 1), 32'h0100_0000};
  endfunction

  function automatic logic [39:0] layout_harq(int queue);
    return {8'(queue + 1), 32'h4000_0000};
  endfunction

  function automatic logic [39:0] layout_desc_ring(int queue);
    return layout_window(queue);
  endfunction

  function automatic logic [39:0] layout_cpl_ring(int queue);
    return layout_window(queue) + 40'h4_0000;
  endfunction

  function automatic logic [39:0] layout_data(int queue);
    return layout_window(queue) + 40'h10_0000;
  endfunction

  // host state after rst_n or a soft reset
  function automatic void forget_all();
    for (int q = 0; q < 8; q++) begin
      window_base[q] = 0;
      window_limit[q] = 0;
      harq_base[q] = 0;
      harq_limit[q] = 0;
      desc_base[q] = 0;
      desc_log2[q] = 0;
      desc_tail[q] = 0;
      desc_head_seen[q] = 0;
      cpl_base[q] = 0;
      cpl_log2[q] = 0;
      cpl_head[q] = 0;
      cpl_phase[q] = 1;
      irq_enable[q] = 0;
    end
    pending.delete();
    finished_tags.delete();
    taken.delete();
    taken_at.delete();
    for (int q = 0; q < 8; q++) posted_tags[q].delete();
    tf_tb_top.u_window_mon.clear_all();
  endfunction

  // Host tasks live in a class because Verilator compiles class methods once,
  // while it inlines module tasks with timing into every caller.
  class host_c;

    task automatic wait_cycles(int cycles);
      repeat (cycles) @(posedge clk);
    endtask

    // Register access
    task automatic reg_write(logic [15:0] addr, logic [31:0] data,
                             logic [1:0] expected_resp = TF_AXI_RESP_OKAY, logic [3:0] strb = 4'hF);
      tf_tb_top.u_axil.write(addr, data, strb, expected_resp);
    endtask

    task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      tf_tb_top.u_axil.read(addr, data, resp);
      check_eq($sformatf("read response at 0x%04h", addr), resp, TF_AXI_RESP_OKAY);
    endtask

    task automatic reg_expect(logic [15:0] addr, logic [31:0] expected, string what,
                              logic [31:0] mask = 32'hFFFF_FFFF);
      logic [31:0] data;
      reg_read(addr, data);
      check_eq($sformatf("%s (0x%04h)", what, addr), data & mask, expected & mask);
    endtask

    task automatic queue_status(input int queue, output logic [31:0] status);
      reg_read(tenant_reg(queue, TF_TQ_STATUS), status);
    endtask

    // window and HARQ partition, copied on OKAY only
    task automatic write_window_reg(int queue, logic [7:0] offset, logic [31:0] value,
                                    logic [1:0] expected_resp = TF_AXI_RESP_OKAY);
      logic [1:0] resp;
      bit answered;
      logic [39:0] field;
      tf_tb_top.u_axil.write_raw(priv_queue_reg(queue, offset), value, 4'hF, resp, answered);
      check(answered, $sformatf("window write of queue %0d not answered", queue));
      check_eq($sformatf("queue %0d window register 0x%02h write response", queue, offset), resp,
               expected_resp);

      if (!answered || resp != TF_AXI_RESP_OKAY) return;
      case (offset & 8'hF8)
        TF_PQ_WIN_BASE_LO: field = window_base[queue];
        TF_PQ_WIN_LIMIT_LO: field = window_limit[queue];
        TF_PQ_HARQ_BASE_LO: field = harq_base[queue];
        default: field = harq_limit[queue];
      endcase

      if (offset[2]) field[39:32] = value[7:0];
      else field[31:0] = value & 32'hFFFF_FFE0;
      case (offset & 8'hF8)
        TF_PQ_WIN_BASE_LO: window_base[queue] = field;
        TF_PQ_WIN_LIMIT_LO: window_limit[queue] = field;
        TF_PQ_HARQ_BASE_LO: harq_base[queue] = field;
        default: harq_limit[queue] = field;
      endcase

      tf_tb_top.u_window_mon.window_base[queue] = window_base[queue];
      tf_tb_top.u_window_mon.window_limit[queue] = window_limit[queue];
      tf_tb_top.u_window_mon.harq_base[queue] = harq_base[queue];
      tf_tb_top.u_window_mon.harq_limit[queue] = harq_limit[queue];
    endtask

    task automatic program_window(int queue, logic [39:0] base, logic [39:0] limit,
                                  logic [39:0] harq_low, logic [39:0] harq_high,
                                  logic [1:0] expected_resp = TF_AXI_RESP_OKAY);
      write_window_reg(queue, TF_PQ_WIN_BASE_LO, base[31:0], expected_resp);
      write_window_reg(queue, TF_PQ_WIN_BASE_HI, 32'(base[39:32]), expected_resp);
      write_window_reg(queue, TF_PQ_WIN_LIMIT_LO, limit[31:0], expected_resp);
      write_window_reg(queue, TF_PQ_WIN_LIMIT_HI, 32'(limit[39:32]), expected_resp);
      write_window_reg(queue, TF_PQ_HARQ_BASE_LO, harq_low[31:0], expected_resp);
      write_window_reg(queue, TF_PQ_HARQ_BASE_HI, 32'(harq_low[39:32]), expected_resp);
      write_window_reg(queue, TF_PQ_HARQ_LIMIT_LO, harq_high[31:0], expected_resp);
      write_window_reg(queue, TF_PQ_HARQ_LIMIT_HI, 32'(harq_high[39:32]), expected_resp);
    endtask

    // Rings, written while the queue is disabled
    task automatic program_rings(int queue, logic [39:0] desc_ring, int desc_size_log2,
                                 logic [39:0] cpl_ring, int cpl_size_log2);
      reg_write(tenant_reg(queue, TF_TQ_DESC_BASE_LO), desc_ring[31:0]);
      reg_write(tenant_reg(queue, TF_TQ_DESC_BASE_HI), 32'(desc_ring[39:32]));
      reg_write(tenant_reg(queue, TF_TQ_DESC_SIZE), 32'(desc_size_log2));
      reg_write(tenant_reg(queue, TF_TQ_CPL_BASE_LO), cpl_ring[31:0]);
      reg_write(tenant_reg(queue, TF_TQ_CPL_BASE_HI), 32'(cpl_ring[39:32]));
      reg_write(tenant_reg(queue, TF_TQ_CPL_SIZE), 32'(cpl_size_log2));

      desc_base[queue] = desc_ring;
      desc_log2[queue] = desc_size_log2;
      tf_tb_top.u_window_mon.set_desc_ring(queue, desc_ring, 1 << desc_size_log2);
      cpl_base[queue] = cpl_ring;
      cpl_log2[queue] = cpl_size_log2;
    endtask

    task automatic set_irq_enable(int queue, logic [2:0] bits);
      reg_write(tenant_reg(queue, TF_TQ_IRQ_ENABLE), 32'(bits));
      irq_enable[queue] = bits;
    endtask

    // Enable clears the four ring pointers and restarts the phase at 1
    task automatic enable_queue(int queue);
      tf_tb_top.u_mem.fill_zero(cpl_base[queue], 32 * (longint'(1) << cpl_log2[queue]));
      tf_tb_top.u_window_mon.set_cpl_ring(queue, cpl_base[queue], 1 << cpl_log2[queue]);

      desc_tail[queue] = 0;
      desc_head_seen[queue] = 0;
      posted_tags[queue].delete();
      cpl_head[queue]  = 0;
      cpl_phase[queue] = 1;

      reg_write(tenant_reg(queue, TF_TQ_CTRL), 32'(1 << TF_QCTRL_ENABLE_BIT));
    endtask

    task automatic setup_queue(int queue, int desc_size_log2 = 6, int cpl_size_log2 = 6);
      program_window(queue, layout_window(queue), layout_window(queue) + LAYOUT_SPAN, layout_harq(
                     queue), layout_harq(queue) + LAYOUT_SPAN);
      program_rings(queue, layout_desc_ring(queue), desc_size_log2, layout_cpl_ring(queue),
                    cpl_size_log2);
      set_irq_enable(queue, 3'b111);
      enable_queue(queue);
    endtask

    // Descriptors
    function automatic logic [31:0] new_tag(int queue);
      tag_sequence++;
      return {4'(queue), 4'($urandom), 24'(tag_sequence)};
    endfunction

    function automatic int desc_entries(int queue);
      return 1 << desc_log2[queue];
    endfunction

    // Software keeps one entry free. With the ring full it rings the doorbell and
    // takes completions until DESC_HEAD moves.
    task automatic post(int queue, desc_t desc, int allowed, bit may_drop = 0);
      int index;
      int waited;
      logic [31:0] head;
      pending_t entry;

      index  = desc_tail[queue];
      waited = 0;
      while (((index + 1) % desc_entries(
          queue
      )) == desc_head_seen[queue]) begin
        reg_read(tenant_reg(queue, TF_TQ_DESC_HEAD), head);
        desc_head_seen[queue] = int'(head);
        if (((index + 1) % desc_entries(queue)) == desc_head_seen[queue]) begin
          int taken;
          doorbell(queue);
          collect(queue, taken);
          wait_cycles(20);
          waited += 20;
          if (waited > 200000) begin
            fail($sformatf("queue %0d descriptor ring stayed full", queue));
            return;
          end
        end
      end

      for (int w = 0; w < TF_DESC_WORDS; w++)
        tf_tb_top.u_mem.poke_word(desc_base[queue] + 40'(64 * index + 4 * w), desc_word(desc, w));
      entry.queue = queue;
      entry.index = index;
      entry.tag = desc_word(desc, TF_DW_TAG);
      entry.allowed = allowed;
      entry.may_drop = may_drop;
      entry.posted = tf_tb_top.cycle;

      if (pending.exists(entry.tag)) fail($sformatf("testbench reused tag 0x%08h", entry.tag));
      pending[entry.tag] = entry;
      posted_tags[queue].push_back(entry.tag);
      if (debug)
        $display(
            "[%0d] host queue %0d post index %0d tag 0x%08h",
            tf_tb_top.cycle,
            queue,
            index,
            entry.tag
        );

      desc_tail[queue] = (index + 1) % desc_entries(queue);
    endtask

    task automatic doorbell(int queue);
      reg_write(tenant_reg(queue, TF_TQ_DESC_TAIL), 32'(desc_tail[queue]));
    endtask

    // expected status, none while no scheduler can take the job
    function automatic int expected_mask(desc_t desc, int dispatched_status);
      if (desc_is_bad(desc)) return status_bit(TF_STATUS_BAD_DESCRIPTOR);
      if (dispatch_possible) return status_bit(dispatched_status);
      return 0;
    endfunction

    function automatic int outstanding(int queue);
      int count = 0;
      foreach (pending[k])
      if (pending[k].queue == queue && pending[k].allowed != 0 && !pending[k].may_drop) count++;
      return count;
    endfunction

    function automatic int outstanding_any(int queue);
      int count = 0;
      foreach (pending[k]) if (pending[k].queue == queue) count++;
      return count;
    endfunction

    function automatic void allow_status(int queue, int status);
      foreach (pending[k]) if (pending[k].queue == queue) pending[k].allowed |= status_bit(status);
    endfunction

    // Completion records
    task automatic take_record(int queue, int slot);
      logic [255:0] beat;
      record_t record;

      beat   = tf_tb_top.u_mem.peek_beat(cpl_base[queue] + 40'(32 * slot));
      record = record_unpack(beat);
      check(!tf_tb_top.u_mem.write_unanswered(cpl_base[queue] + 40'(32 * slot)), $sformatf(
            "queue %0d record %0d visible before its write response", queue, slot));
      if (debug)
        $display(
            "[%0d] host queue %0d slot %0d: %s index %0d tag 0x%08h phase %0d",
            tf_tb_top.cycle,
            queue,
            slot,
            status_name(
                record.status
            ),
            record.index,
            record.tag,
            record.phase
        );

      check_eq($sformatf("queue %0d record %0d phase", queue, slot), record.phase,
               cpl_phase[queue]);
      check_eq($sformatf("queue %0d record %0d queue field", queue, slot), record.queue, queue);
      check_eq($sformatf("queue %0d record %0d words 4 to 7", queue, slot), record.rest, 0);

      if (!pending.exists(record.tag)) begin
        fail($sformatf(
             "queue %0d record %0d for descriptor %0d (tag 0x%08h, %s) %s",
             queue,
             slot,
             record.index,
             record.tag,
             status_name(
                 record.status
             ),
             finished_tags.exists(
                 record.tag
             ) ? "completed a second time" : "that is not outstanding"
             ));
      end else begin
        pending_t entry;
        entry = pending[record.tag];
        check_eq($sformatf("queue %0d tag 0x%08h descriptor index", queue, record.tag),
                 record.index, entry.index);
        check((entry.allowed & status_bit(record.status)) != 0, $sformatf(
              "queue %0d descriptor %0d completed with %s, allowed mask 0x%02h",
              queue,
              entry.index,
              status_name(
                  record.status
              ),
              entry.allowed
              ));
        if (record.status != TF_STATUS_OK && record.status != TF_STATUS_CRC_FAIL) begin
          check_eq($sformatf("queue %0d descriptor %0d half-iterations", queue, entry.index),
                   record.half_iterations, 0);
          check_eq($sformatf("queue %0d descriptor %0d cycles", queue, entry.index), record.cycles,
                   0);
        end
        pending.delete(record.tag);
        finished_tags[record.tag] = 1;
        taken.push_back(record);
        taken_at.push_back(tf_tb_top.cycle);
      end

      completed[queue]++;
      tf_tb_top.u_window_mon.consume(queue, slot);
    endtask

    function automatic int cpl_entries(int queue);
      return 1 << cpl_log2[queue];
    endfunction

    function automatic void advance_head(int queue);
      cpl_head[queue] = (cpl_head[queue] + 1) % cpl_entries(queue);
      if (cpl_head[queue] == 0) cpl_phase[queue] = !cpl_phase[queue];
    endfunction

    // Takes every record up to CPL_TAIL and hands the slots back
    task automatic collect(input int queue, output int taken, input bit give_back = 1);
      logic [31:0] tail;
      taken = 0;
      reg_read(tenant_reg(queue, TF_TQ_CPL_TAIL), tail);
      if (tail >= 32'(cpl_entries(queue))) begin
        fail($sformatf("queue %0d CPL_TAIL 0x%0h beyond its ring", queue, tail));
        return;
      end

      while (cpl_head[queue] != int'(tail)) begin
        take_record(queue, cpl_head[queue]);
        advance_head(queue);
        taken++;
      end

      if (taken != 0 && give_back)
        reg_write(tenant_reg(queue, TF_TQ_CPL_HEAD), 32'(cpl_head[queue]));
    endtask

    // Takes records by their phase bit alone, for when the pointers were reset
    task automatic collect_by_phase(input int queue, output int taken);
      record_t record;
      taken = 0;
      for (int n = 0; n < cpl_entries(queue); n++) begin
        record =
            record_unpack(tf_tb_top.u_mem.peek_beat(cpl_base[queue] + 40'(32 * cpl_head[queue])));
        if (record.phase != cpl_phase[queue]) break;
        take_record(queue, cpl_head[queue]);
        advance_head(queue);
        taken++;
      end
    endtask

    task automatic wait_completions(int queue, int timeout = 200000);
      int taken;
      int waited;
      waited = 0;
      forever begin
        collect(queue, taken);
        if (outstanding(queue) == 0) break;
        if (waited > timeout) begin
          fail($sformatf(
               "queue %0d still expects %0d completions after %0d cycles",
               queue,
               outstanding(
                   queue
               ),
               waited
               ));
          break;
        end
        wait_cycles(50);
        waited += 50;
      end
    endtask

    task automatic wait_status(input int queue, input int bit_index, input bit value,
                               output logic [31:0] status, input int timeout = 100000);
      int waited;
      waited = 0;
      forever begin
        queue_status(queue, status);
        if (status[bit_index] == value) break;
        if (waited > timeout) begin
          fail($sformatf(
               "queue %0d QSTATUS bit %0d not %0d after %0d cycles (0x%08h)",
               queue,
               bit_index,
               value,
               waited,
               status
               ));
          break;
        end
        wait_cycles(20);
        waited += 20;
      end
    endtask

    // Interrupts
    task automatic check_irq_line(int queue);
      logic [31:0] status;
      reg_read(tenant_reg(queue, TF_TQ_IRQ_STATUS), status);
      @(posedge clk);
      check_eq($sformatf("queue %0d irq line against IRQ_STATUS 0x%0h", queue, status), irq[queue],
               |(status[2:0] & irq_enable[queue]));
    endtask

    // Waits for the queue's irq line, then reads IRQ_STATUS and clears what it found
    task automatic serve_irq(input int queue, output logic [31:0] status,
                             input int timeout = 100000);
      int waited;
      waited = 0;
      status = 0;
      while (!irq[queue]) begin
        @(posedge clk);
        waited++;
        if (waited > timeout) begin
          fail($sformatf("queue %0d irq not raised within %0d cycles", queue, timeout));
          return;
        end
      end

      reg_read(tenant_reg(queue, TF_TQ_IRQ_STATUS), status);
      check(|(status[2:0] & irq_enable[queue]), $sformatf(
            "queue %0d irq high with IRQ_STATUS 0x%0h", queue, status));
      if (status != 0) reg_write(tenant_reg(queue, TF_TQ_IRQ_STATUS), status);
    endtask

    task automatic expect_irq_status(int queue, logic [2:0] expected, logic [2:0] mask = 3'b111);
      logic [31:0] status;
      reg_read(tenant_reg(queue, TF_TQ_IRQ_STATUS), status);
      check_eq($sformatf("queue %0d IRQ_STATUS", queue), status & 32'(mask), 32'(expected & mask));
      @(posedge clk);
      check_eq($sformatf("queue %0d irq line with IRQ_STATUS 0x%0h", queue, status), irq[queue],
               |(status[2:0] & irq_enable[queue]));
      if ((status & 32'(mask)) != 0)
        reg_write(tenant_reg(queue, TF_TQ_IRQ_STATUS), status & 32'(mask));
    endtask

    // drain
    task automatic drain(int queue);
      logic [31:0] status;
      reg_write(tenant_reg(queue, TF_TQ_CTRL), 32'(1 << TF_QCTRL_DRAIN_BIT));
      wait_status(queue, TF_QSTAT_DRAIN_DONE_BIT, 1, status);
      check_eq($sformatf("queue %0d enabled after drain", queue), status[TF_QSTAT_ENABLED_BIT], 0);
      check_eq($sformatf("queue %0d jobs in flight after drain", queue),
               status[TF_QSTAT_INFLIGHT_LSB+:4], 0);
    endtask

    // Queue reset. Fetched jobs end ABORTED and unfetched ones are discarded.
    task automatic queue_reset(int queue);
      logic [31:0] status;
      allow_status(queue, TF_STATUS_ABORTED);
      reg_write(tenant_reg(queue, TF_TQ_CTRL), 32'(1 << TF_QCTRL_RESET_BIT));
      wait_status(queue, TF_QSTAT_RESET_BUSY_BIT, 0, status);
      reset_finished(queue, status);
    endtask

    // Bookkeeping once reset busy has cleared, with the QSTATUS that showed it
    task automatic reset_finished(int queue, logic [31:0] status);
      logic [31:0] head;
      logic [31:0] tail;
      int taken;
      int discarded;

      check_reset_done(queue, status);

      // descriptors from DESC_HEAD to the tail were never fetched
      reg_read(tenant_reg(queue, TF_TQ_DESC_HEAD), head);
      reg_read(tenant_reg(queue, TF_TQ_DESC_TAIL), tail);
      check_eq($sformatf("queue %0d DESC_TAIL after reset", queue), tail, desc_tail[queue]);
      discarded = (desc_tail[queue] - int'(head) + desc_entries(queue)) % desc_entries(queue);
      collect(queue, taken);
      for (int n = 0; n < discarded && n < posted_tags[queue].size(); n++) begin
        logic [31:0] tag;
        tag = posted_tags[queue][posted_tags[queue].size()-1-n];
        if (finished_tags.exists(tag))
          fail($sformatf(
               "queue %0d tag 0x%08h completed, but DESC_HEAD %0d says it was not fetched",
               queue,
               tag,
               head
               ));
        if (pending.exists(tag)) pending.delete(tag);
      end

      forget_queue(queue, $sformatf("fetched (DESC_HEAD %0d) but not completed by reset done", head
                   ));
      posted_tags[queue].delete();
      expect_irq_status(queue, 3'b100, 3'b100);
    endtask

    // Drops the queue's scoreboard entries, failing those that had to complete
    function automatic void forget_queue(int queue, string reason);
      logic [31:0] tags[$];
      foreach (pending[k]) if (pending[k].queue == queue) tags.push_back(k);
      foreach (tags[i]) begin
        if (!pending[tags[i]].may_drop)
          fail($sformatf(
               "queue %0d descriptor %0d (tag 0x%08h) %s",
               queue,
               pending[tags[i]].index,
               tags[i],
               reason
               ));
        pending.delete(tags[i]);
      end
    endfunction

    task automatic check_reset_done(int queue, logic [31:0] status);
      check_eq($sformatf("queue %0d QSTATUS after reset", queue), status & 32'h000F_033F,
               32'h0000_0030);
    endtask

    // Input from and output to hex files of one byte per line
    task automatic load_file(logic [39:0] addr, string path, int bytes);
      for (int i = 0; i < bytes; i++) file_bytes[i] = 8'h00;
      $readmemh(path, file_bytes, 0, bytes - 1);
      for (int i = 0; i < bytes; i++) tf_tb_top.u_mem.poke_byte(addr + 40'(i), file_bytes[i]);
    endtask

    task automatic compare_file(logic [39:0] addr, string path, int bytes, string what);
      int mismatches;
      $readmemh(path, file_bytes, 0, bytes - 1);
      mismatches = 0;
      for (int i = 0; i < bytes; i++) begin
        logic [7:0] got;
        got = tf_tb_top.u_mem.peek_byte(addr + 40'(i));
        if (got != file_bytes[i]) begin
          if (mismatches < 8)
            $display("  %s byte %0d: got 0x%02h, expected 0x%02h", what, i, got, file_bytes[i]);
          mismatches++;
        end
      end
      check(mismatches == 0, $sformatf(
            "%s: %0d of %0d bytes differ from %s", what, mismatches, bytes, path));
    endtask

  endclass

  host_c h = new;

endmodule
