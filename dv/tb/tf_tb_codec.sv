// Encode and demap job tests of the whole block, from job files of gen_jobs.py
module tf_tb_codec (
    input       clk,
    input       rst_n,
    input [7:0] irq
);

  import tf_tb_pkg::*;

  localparam int CLIENT_DEMAP = 8;
  localparam int FLAG_FROM_ENCODE = 'h400;

  // extra cycles of a symbol-input decode job beside a demap stream
  localparam longint DR10_EXTRA_CYCLES = 1024;
  localparam real DEMAP_RATE_TARGET = 3.8;

  // Demap job bursts at the AXI4 master
  longint demap_first_read = -1;
  longint demap_last_response = -1;
  longint demap_reads = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (tf_tb_top.axi_arvalid && tf_tb_top.axi_arready && int'(tf_tb_top.axi_arid) == CLIENT_DEMAP)
      begin
        if (demap_first_read < 0) demap_first_read = tf_tb_top.cycle;
        demap_reads++;
      end
      if (tf_tb_top.axi_bvalid && tf_tb_top.axi_bready && int'(tf_tb_top.axi_bid) == CLIENT_DEMAP)
        demap_last_response = tf_tb_top.cycle;
    end
  end

  class codec_c;

    // Doorbell to interrupt of one posted job, IRQ_STATUS cleared first
    task automatic timed_job(int queue, int index, output longint cycles);
      logic [31:0] status;
      longint start;

      u_decode.d.prepare(tf_tb_top.u_decode.entries[index]);
      u_host.h.post(queue, tf_tb_top.u_decode.entries[index].desc, status_bit(
                    tf_tb_top.u_decode.results[tf_tb_top.u_decode.entries[index].result].status));
      u_host.h.reg_read(tenant_reg(queue, TF_TQ_IRQ_STATUS), status);
      if (status != 0) u_host.h.reg_write(tenant_reg(queue, TF_TQ_IRQ_STATUS), status);

      start = tf_tb_top.cycle;
      u_host.h.doorbell(queue);
      wait (irq[queue] || tf_tb_top.cycle > start + 400000);
      cycles = tf_tb_top.cycle - start;

      check(irq[queue], $sformatf("queue %0d job %0d never completed", queue, index));
      u_host.h.wait_completions(queue, 400000);
      u_decode.d.check_taken();
    endtask

    // decode job of queue 1 alone, then beside a demap stream on queue 0
    task automatic test_dr10();
      int decode_jobs[$];
      longint alone;
      longint beside;
      longint start;
      foreach (tf_tb_top.u_decode.entries[i])
        if (!tf_tb_top.u_decode.entries[i].wait_only && tf_tb_top.u_decode.entries[i].queue == 1)
          decode_jobs.push_back(i);
      if (decode_jobs.size() != 2) begin
        fail("codec_dr10 needs two decode jobs on queue 1");
        return;
      end

      u_decode.d.setup(0);
      u_decode.d.setup(1);

      timed_job(1, decode_jobs[0], alone);
      fork
        u_decode.d.run_queue(0);
      join_none

      start = tf_tb_top.cycle;
      wait (demap_reads > 16 || tf_tb_top.cycle > start + 400000);
      if (demap_reads <= 16) fail("the demap jobs of queue 0 made 16 reads in 400000 cycles");
      u_host.h.wait_cycles(random_range(500, 3000));

      check(u_host.h.outstanding(0) != 0, "demap jobs ran out before the decode job was posted");
      timed_job(1, decode_jobs[1], beside);
      check(u_host.h.outstanding(0) != 0, "demap jobs ran out before the decode job completed");
      $display(
          "dr10: decode job completed %0d cycles after its doorbell alone and %0d beside the demap jobs (bound %0d + %0d)",
          alone, beside, alone, DR10_EXTRA_CYCLES);
      check(beside <= alone + DR10_EXTRA_CYCLES, $sformatf(
            "dr10: decode job beside demap jobs took %0d cycles, %0d alone, bound %0d more",
            beside,
            alone,
            DR10_EXTRA_CYCLES
            ));

      wait fork;
      u_decode.d.check_taken();
    endtask

    // Sustained demap rate of one long job with 100-cycle reads
    task automatic test_rate();
      longint symbols;
      longint span;
      real rate;
      logic [31:0] word0;

      u_decode.d.run_all();
      word0 = desc_word(tf_tb_top.u_decode.entries[0].desc, 0);
      symbols = longint'(desc_word(tf_tb_top.u_decode.entries[0].desc, TF_DW_E) & 32'hF_FFFF) /
          (2 * (longint'(word0[10:8]) + 1));

      span = demap_last_response - demap_first_read;
      rate = real'(symbols) / real'(span);
      $display(
          "demap rate: %0d symbols in %0d cycles from the first read to the last write response = %.3f symbols per cycle (target %.1f)",
          symbols, span, rate, DEMAP_RATE_TARGET);

      check(demap_first_read >= 0 && demap_last_response > demap_first_read,
            "demap rate: no demap read or write seen");
      check(rate >= DEMAP_RATE_TARGET, $sformatf(
            "demap rate %.3f symbols per cycle below %.1f", rate, DEMAP_RATE_TARGET));
    endtask

    // Encode output mapped to strong LLRs (bit 0 to +100, bit 1 to -100) as decode input
    function automatic void encode_to_llr(desc_t encode, desc_t decode);
      logic [39:0] from = u_decode.d.address(encode, TF_DW_OUT_LO);
      logic [39:0] to = u_decode.d.address(decode, TF_DW_IN_LO);
      int e = int'(desc_word(encode, TF_DW_E) & 32'hF_FFFF);
      for (int m = 0; m < e; m++) begin
        logic [7:0] coded = tf_tb_top.u_mem.peek_byte(from + 40'(m / 8));
        tf_tb_top.u_mem.poke_byte(to + 40'(m), coded[m%8] ? 8'h9C : 8'h64);
      end
    endfunction

    task automatic test_roundtrip();
      int last_encode = -1;
      u_decode.d.setup(0);
      foreach (tf_tb_top.u_decode.entries[i]) begin
        if (tf_tb_top.u_decode.entries[i].wait_only) begin
          u_decode.d.finish_queue(0);
          continue;
        end
        if ((tf_tb_top.u_decode.entries[i].flags & FLAG_FROM_ENCODE) != 0) begin
          if (last_encode < 0) begin
            fail("round trip decode job without an encode job before it");
            return;
          end
          encode_to_llr(tf_tb_top.u_decode.entries[last_encode].desc,
                        tf_tb_top.u_decode.entries[i].desc);
        end else last_encode = i;
        u_decode.d.prepare(tf_tb_top.u_decode.entries[i]);
        u_host.h.post(0, tf_tb_top.u_decode.entries[i].desc, status_bit(
                      tf_tb_top.u_decode.results[tf_tb_top.u_decode.entries[i].result].status));
        u_host.h.doorbell(0);
      end
      u_decode.d.finish_queue(0);
    endtask

    // Statistics counters against the completion records
    task automatic read_counter(int queue, int counter, output logic [63:0] value);
      logic [31:0] low;
      logic [31:0] high;

      u_host.h.reg_read(tenant_reg(queue, TF_TQ_STAT_JOBS_LO + 12'(8 * counter)), low);
      u_host.h.reg_read(tenant_reg(queue, TF_TQ_STAT_JOBS_HI + 12'(8 * counter)), high);
      value = {high, low};
    endtask

    task automatic check_counters(int queue, string when);
      logic [63:0] value;
      longint expected[4];
      string names[4] = '{"STAT_JOBS", "STAT_ITERS", "STAT_CRC_FAIL", "STAT_CYCLES"};

      expected[0] = u_decode.d.queue_jobs[queue];
      expected[1] = u_decode.d.queue_half[queue];
      expected[2] = u_decode.d.queue_crc_fail[queue];
      expected[3] = u_decode.d.queue_cycles[queue];
      $display(
          "[%0d] queue %0d counters %s, expected jobs %0d, half-iterations %0d, CRC failures %0d, cycles %0d",
          tf_tb_top.cycle, queue, when, expected[0], expected[1], expected[2], expected[3]);

      for (int c = 0; c < 4; c++) begin
        read_counter(queue, c, value);
        check(value == 64'(expected[c]), $sformatf(
              "queue %0d %s %s: read %0d, expected %0d", queue, names[c], when, value, expected[c]
              ));
      end
    endtask

    task automatic test_stats();
      logic [63:0] value;
      logic [63:0] previous;
      int changes;
      bit done;
      // every queue up to its first wait, then the counters
      for (int q = 0; q < 4; q++) begin
        u_decode.d.setup(q);
        u_decode.d.stop_after_wait[q] = 1;
      end
      for (int q = 0; q < 4; q++) begin
        fork
          automatic int queue = q;
          u_decode.d.run_queue(queue);
        join_none
      end

      wait fork;
      u_decode.d.check_taken();
      for (int q = 0; q < 4; q++) check_counters(q, "after the first jobs");

      // a queue reset clears the counters of that queue only
      u_host.h.queue_reset(0);
      u_decode.d.check_taken();
      u_decode.d.queue_jobs[0] = 0;
      u_decode.d.queue_half[0] = 0;
      u_decode.d.queue_crc_fail[0] = 0;
      u_decode.d.queue_cycles[0] = 0;
      for (int q = 0; q < 4; q++)
        check_counters(q, q == 0 ? "after its queue reset" : "after the reset of queue 0");
      u_host.h.enable_queue(0);

      // more jobs on queue 0, with STAT_CYCLES read while it changes
      u_decode.d.stop_after_wait[0] = 0;
      done = 0;
      changes = 0;
      previous = 0;
      fork
        begin
          u_decode.d.run_queue(0);
          done = 1;
        end
        while (!done) begin
          read_counter(0, 3, value);
          check(value >= previous, $sformatf(
                "STAT_CYCLES went back from %0d to %0d", previous, value));
          if (value != previous) changes++;
          previous = value;
          u_host.h.wait_cycles(random_range(0, 50));
        end
      join
      u_decode.d.check_taken();
      $display("STAT_CYCLES of queue 0 seen changing %0d times while it was read", changes);
      check(changes >= 2, $sformatf("STAT_CYCLES changed only %0d times while it was read", changes
            ));
      check(previous <= 64'(u_decode.d.queue_cycles[0]), "STAT_CYCLES read above its final value");
      check_counters(0, "after the jobs that followed its reset");
    endtask

    task automatic run(string name);
      string file;
      u_host.dispatch_possible = 1;

      if (!$value$plusargs("jobs=%s", file)) begin
        fail("codec tests need +jobs=FILE from gen_jobs.py");
        return;
      end

      if (!u_decode.d.load(file)) return;
      case (name)
        "codec_rate", "codec_dr10": u_decode.d.memory(100, 100, 0);
        default: u_decode.d.memory(1, 60, 20);
      endcase
      case (name)
        "codec_dr10": test_dr10();
        "codec_rate": test_rate();
        "codec_roundtrip": test_roundtrip();
        "codec_stats": test_stats();
        default: u_decode.d.run_all();
      endcase

      check(u_decode.d.jobs_checked != 0, "no job was checked");
      $display("codec: %0d jobs checked, %0d ended ABORTED", u_decode.d.jobs_checked,
               u_decode.d.jobs_aborted);
    endtask

  endclass

  codec_c c = new;

endmodule
