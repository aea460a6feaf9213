// tf_enc against the model
module tf_enc_tb;

  `include "tf_defs.vh"

  localparam int JW = TF_JOB_WIDTH;
  localparam int INJECT_READ_BUS = 1;
  localparam int INJECT_WRITE_BUS = 2;

  int seed;
  int stall_percent;
  int latency_max;
  int fixed_latency;
  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  bit clk = 0;
  bit rst_n = 1;
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("[%0d] ERROR: %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic bit random_percent(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  // DUT
  logic          job_valid;
  logic [JW-1:0] job_word;
  logic          end_ready;
  logic [   7:0] qm_abort_mask;
  logic          dma_rd_req_ready;
  logic          dma_rd_valid;
  logic [ 255:0] dma_rd_data;
  logic          dma_rd_last;
  logic [   1:0] dma_rd_status;
  logic          dma_wr_req_ready;
  logic          dma_wr_ready;
  logic          dma_wr_resp_valid;
  logic [   1:0] dma_wr_resp_status;
  wire           job_ready;
  wire           unit_busy;
  wire           rd_req_valid;
  wire  [   2:0] rd_req_queue;
  wire           rd_req_region;
  wire  [  39:0] rd_req_addr;
  wire  [  11:0] rd_req_beats;
  wire           rd_ready;
  wire           wr_req_valid;
  wire  [   2:0] wr_req_queue;
  wire           wr_req_region;
  wire  [  39:0] wr_req_addr;
  wire  [  11:0] wr_req_beats;
  wire           wr_valid;
  wire  [ 255:0] wr_data;
  wire  [  31:0] wr_strb;
  wire           wr_last;
  wire           wr_resp_ready;
  wire           end_valid;
  wire  [   6:0] end_handle;
  wire  [   3:0] end_status;
  wire  [   4:0] end_half_iterations;
  wire  [  31:0] end_cycles;
  wire  [  31:0] end_used_cycles;

  tf_enc dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_valid          (job_valid),
      .job_ready          (job_ready),
      .job_word           (job_word),
      .unit_busy          (unit_busy),
      .enc_rd_req_valid   (rd_req_valid),
      .dma_rd_req_ready   (dma_rd_req_ready),
      .enc_rd_req_queue   (rd_req_queue),
      .enc_rd_req_region  (rd_req_region),
      .enc_rd_req_addr    (rd_req_addr),
      .enc_rd_req_beats   (rd_req_beats),
      .dma_rd_valid       (dma_rd_valid),
      .enc_rd_ready       (rd_ready),
      .dma_rd_data        (dma_rd_data),
      .dma_rd_last        (dma_rd_last),
      .dma_rd_status      (dma_rd_status),
      .enc_wr_req_valid   (wr_req_valid),
      .dma_wr_req_ready   (dma_wr_req_ready),
      .enc_wr_req_queue   (wr_req_queue),
      .enc_wr_req_region  (wr_req_region),
      .enc_wr_req_addr    (wr_req_addr),
      .enc_wr_req_beats   (wr_req_beats),
      .enc_wr_valid       (wr_valid),
      .dma_wr_ready       (dma_wr_ready),
      .enc_wr_data        (wr_data),
      .enc_wr_strb        (wr_strb),
      .enc_wr_last        (wr_last),
      .dma_wr_resp_valid  (dma_wr_resp_valid),
      .enc_wr_resp_ready  (wr_resp_ready),
      .dma_wr_resp_status (dma_wr_resp_status),
      .end_valid          (end_valid),
      .end_ready          (end_ready),
      .end_handle         (end_handle),
      .end_status         (end_status),
      .end_half_iterations(end_half_iterations),
      .end_cycles         (end_cycles),
      .end_used_cycles    (end_used_cycles),
      .qm_abort_mask      (qm_abort_mask)
  );

  // Jobs from the vector file
  typedef struct {
    int handle;
    logic [39:0] window_base;
    logic [39:0] window_limit;
    logic [39:0] output_addr;
    int output_bytes;
    int status;
    int k;
    int e;
    int inject;
    int abort_after;
    logic [39:0] inject_addr;
    logic [JW-1:0] word;
    logic [7:0] expected[];
  } job_t;

  typedef struct {
    logic [39:0] addr;
    logic [7:0]  data[];
  } preload_t;

  job_t jobs[$];
  preload_t preloads[$][$];

  function automatic bit read_bytes(int fd, int count, ref logic [7:0] data[]);
    string line;
    logic [255:0] beat;
    data = new[count];
    for (int n = 0; n < (count + 31) / 32; n++) begin
      if (!$fgets(line, fd) || $sscanf(line, "%h", beat) != 1) return 0;
      for (int b = 0; b < 32 && 32 * n + b < count; b++) data[32*n+b] = beat[8*b+:8];
    end
    return 1;
  endfunction

  function automatic bit load(string path);
    int fd;
    int count;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open vectors '%s'", path));
      return 0;
    end
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2) continue;
      case (line[0])
        "J": begin
          job_t j;
          preload_t none[$];
          if ($sscanf(
                  line,
                  "J %h %h %h %h %h %h %h %h %h %d %h",
                  j.handle,
                  j.window_base,
                  j.window_limit,
                  j.output_addr,
                  j.output_bytes,
                  j.status,
                  j.k,
                  j.e,
                  j.inject,
                  j.abort_after,
                  j.inject_addr
              ) != 11 || !$fgets(
                  line, fd
              ) || $sscanf(
                  line, "%h", j.word
              ) != 1) begin
            fail($sformatf("bad job line '%s'", line));
            return 0;
          end
          jobs.push_back(j);
          preloads.push_back(none);
        end
        "P": begin
          preload_t p;
          if (jobs.size() == 0 || $sscanf(
                  line, "P %h %h", p.addr, count
              ) != 2 || !read_bytes(
                  fd, count, p.data
              )) begin
            fail($sformatf("bad preload '%s'", line));
            return 0;
          end
          preloads[$].push_back(p);
        end
        "X": begin
          if (jobs.size() == 0 || $sscanf(
                  line, "X %h", count
              ) != 1 || count != jobs[$].output_bytes || !read_bytes(
                  fd, count, jobs[$].expected
              )) begin
            fail($sformatf("bad expected output '%s'", line));
            return 0;
          end
        end
        default: begin
          fail($sformatf("unexpected line '%s'", line));
          return 0;
        end
      endcase
    end
    $fclose(fd);
    foreach (jobs[n])
    if (jobs[n].expected.size() != jobs[n].output_bytes) begin
      fail($sformatf("job %0d has no expected output", n));
      return 0;
    end
    return jobs.size() != 0;
  endfunction

  // Memory seen by the DMA client model
  logic [7:0] memory[longint];
  logic [7:0] written[longint];
  int current = -1;
  logic [2:0] current_queue;

  function automatic logic [7:0] memory_byte(longint addr);
    if (memory.exists(addr)) return memory[addr];
    return 8'($urandom);
  endfunction

  function automatic bit inside_window(logic [39:0] addr, int beats);
    return addr >= jobs[current].window_base &&
        longint'(addr) + 32 * beats <= longint'(jobs[current].window_limit);
  endfunction

  function automatic void check_request(string kind, logic [2:0] queue, logic region,
                                        logic [39:0] addr, logic [11:0] beats);
    check(current >= 0, {kind, " request without a job"});
    if (current < 0) return;
    check(queue == current_queue, $sformatf(
          "%s request of queue %0d, job of queue %0d", kind, queue, current_queue));
    check(region == TF_DMA_REGION_WINDOW, {kind, " request not in the window region"});
    check(addr[4:0] == 0, $sformatf("%s request address 0x%010h not 32-byte aligned", kind, addr));
    check(beats != 0, $sformatf("%s request of 0 beats", kind));
  endfunction

  // Requests raised more than two cycles after the abort mask rose
  bit read_offered = 0;
  bit write_offered = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (mask_cycle >= 0 && cycle > mask_cycle + 2) begin
        if (rd_req_valid && !read_offered) late_requests++;
        if (wr_req_valid && !write_offered) late_requests++;
      end
      read_offered  = rd_req_valid && !dma_rd_req_ready;
      write_offered = wr_req_valid && !dma_wr_req_ready;
    end
  end

  // Read port. Requests are answered in order after a random latency, with
  // REGION for a request outside the window and BUS on the beat at the
  // injected address.
  typedef struct {
    longint due;
    logic [255:0] data;
    logic last;
    logic [1:0] status;
  } beat_t;
  beat_t read_beats[$];
  int reads_outstanding = 0;
  int read_requests = 0;
  longint mask_cycle = -1;
  longint late_requests = 0;
  longint last_read_due = 0;
  longint first_read_request = -1;
  longint first_read_beat = -1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_rd_req_ready <= 0;
      dma_rd_valid <= 0;
      read_beats.delete();
      reads_outstanding = 0;
    end else begin
      if (rd_req_valid && dma_rd_req_ready) begin
        longint due;
        check_request("read", rd_req_queue, rd_req_region, rd_req_addr, rd_req_beats);
        read_requests++;
        if (first_read_request < 0) first_read_request = cycle;
        if ($test$plusargs("trace"))
          $display("[%0d] read request 0x%010h, %0d beats", cycle, rd_req_addr, rd_req_beats);
        due = cycle + (fixed_latency != 0 ? fixed_latency : $urandom_range(2, latency_max));
        if (due < last_read_due) due = last_read_due;
        last_read_due = due;
        if (current >= 0 && !inside_window(rd_req_addr, int'(rd_req_beats))) begin
          beat_t b;
          b.due = due;
          b.data = {8{$urandom}};
          b.last = 1;
          b.status = TF_DMA_STATUS_REGION;
          read_beats.push_back(b);
          reads_outstanding++;
        end else begin
          for (int n = 0; n < int'(rd_req_beats); n++) begin
            beat_t  b;
            longint addr;
            addr  = longint'(rd_req_addr) + 32 * n;
            b.due = due + n;
            for (int i = 0; i < 32; i++) b.data[8*i+:8] = memory_byte(addr + i);
            b.last = (n == int'(rd_req_beats) - 1);
            b.status = (current >= 0 && jobs[current].inject == INJECT_READ_BUS &&
                        addr == longint'(jobs[current].inject_addr)) ?
                TF_DMA_STATUS_BUS : TF_DMA_STATUS_OK;
            read_beats.push_back(b);
            reads_outstanding++;
          end
        end
      end
      if (dma_rd_valid && rd_ready) begin
        if (first_read_beat < 0) first_read_beat = cycle;
        void'(read_beats.pop_front());
        reads_outstanding--;
      end
      dma_rd_req_ready <= !random_percent(stall_percent);
      // a beat stays offered until it is taken
      if (!(dma_rd_valid && !rd_ready)) begin
        if (read_beats.size() > 0 && read_beats[0].due <= cycle && !random_percent(
                stall_percent
            )) begin
          dma_rd_valid  <= 1;
          dma_rd_data   <= read_beats[0].data;
          dma_rd_last   <= read_beats[0].last;
          dma_rd_status <= read_beats[0].status;
        end else begin
          dma_rd_valid  <= 0;
          dma_rd_data   <= {8{$urandom}};
          dma_rd_last   <= 1'($urandom);
          dma_rd_status <= 2'($urandom);
        end
      end
    end
  end

  // Write port. Data beats must follow their request, and every request gets
  // one response.
  typedef struct {
    logic [39:0] addr;
    int beats;
    int received;
    logic [1:0] status;
    longint due;
  } write_t;
  write_t writes[$];
  int write_requests = 0;
  int writes_outstanding = 0;
  longint bytes_written = 0;
  int twice = 0;
  longint last_write_beat = -1;
  longint last_write_response = -1;

  function automatic int data_request();
    foreach (writes[i]) if (writes[i].received < writes[i].beats) return i;
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_wr_req_ready <= 0;
      dma_wr_ready <= 0;
      dma_wr_resp_valid <= 0;
      writes.delete();
      writes_outstanding = 0;
    end else begin
      int r;
      if (wr_req_valid && dma_wr_req_ready) begin
        write_t w;
        check_request("write", wr_req_queue, wr_req_region, wr_req_addr, wr_req_beats);
        write_requests++;
        if ($test$plusargs("trace"))
          $display("[%0d] write request 0x%010h, %0d beats", cycle, wr_req_addr, wr_req_beats);
        w.addr = wr_req_addr;
        w.beats = int'(wr_req_beats);
        w.received = 0;
        w.status = TF_DMA_STATUS_OK;
        if (current >= 0 && !inside_window(wr_req_addr, w.beats)) w.status = TF_DMA_STATUS_REGION;
        else if (current >= 0 && jobs[current].inject == INJECT_WRITE_BUS &&
                 jobs[current].inject_addr >= wr_req_addr &&
                 longint'(jobs[current].inject_addr) < longint'(wr_req_addr) + 32 * w.beats)
          w.status = TF_DMA_STATUS_BUS;
        w.due = -1;
        writes.push_back(w);
        writes_outstanding++;
      end
      if (wr_valid && dma_wr_ready) begin
        r = data_request();
        if (r < 0) fail("write beat without a request");
        else begin
          longint addr;
          addr = longint'(writes[r].addr) + 32 * writes[r].received;
          check(wr_last == (writes[r].received == writes[r].beats - 1), $sformatf(
                "wr_last %0d on beat %0d of %0d", wr_last, writes[r].received, writes[r].beats));
          if (writes[r].status != TF_DMA_STATUS_REGION)
            for (int i = 0; i < 32; i++)
            if (wr_strb[i]) begin
              if (written.exists(addr + i)) twice++;
              written[addr+i] = wr_data[8*i+:8];
              bytes_written++;
            end
          writes[r].received++;
          last_write_beat = cycle;
          if (writes[r].received == writes[r].beats)
            writes[r].due = cycle + (fixed_latency != 0 ? fixed_latency : $urandom_range(
                1, latency_max
            ));
        end
      end
      if (dma_wr_resp_valid && wr_resp_ready) begin
        last_write_response = cycle;
        void'(writes.pop_front());
        writes_outstanding--;
      end
      dma_wr_req_ready <= !random_percent(stall_percent);
      r = data_request();
      dma_wr_ready <= (r >= 0 && !(wr_valid && dma_wr_ready && writes[r].received == writes[r].beats))
          && !random_percent(
          stall_percent
      );
      if (!(dma_wr_resp_valid && !wr_resp_ready)) begin
        if (writes.size() > 0 && writes[0].received == writes[0].beats && writes[0].due >= 0 &&
            writes[0].due <= cycle && !random_percent(
                stall_percent
            )) begin
          dma_wr_resp_valid  <= 1;
          dma_wr_resp_status <= writes[0].status;
        end else begin
          dma_wr_resp_valid  <= 0;
          dma_wr_resp_status <= 2'($urandom);
        end
      end
    end
  end

  // One job from the job handshake to its end
  longint taken_at;
  longint offered_at;
  longint job_cycles [$];
  longint job_latency[$];

  task automatic run_job(int index);
    job_t j;
    string name;
    bit aborted;
    longint limit;
    int status;
    j = jobs[index];
    name = $sformatf("job %0d (K %0d, E %0d)", index, j.k, j.e);

    memory.delete();
    written.delete();
    foreach (preloads[index][p])
      foreach (preloads[index][p].data[i])
        memory[longint'(preloads[index][p].addr)+i] = preloads[index][p].data[i];

    current = index;
    current_queue = 3'(j.handle >> 4);
    mask_cycle = -1;
    late_requests = 0;
    read_requests = 0;
    write_requests = 0;
    bytes_written = 0;
    twice = 0;
    first_read_request = -1;
    first_read_beat = -1;
    last_write_beat = -1;
    last_write_response = -1;

    // dispatch
    check(!unit_busy, {name, ": unit_busy before dispatch"});
    job_valid <= 1;
    job_word  <= j.word;
    @(posedge clk);
    limit = cycle + 100_000;
    while (!job_ready && cycle < limit) @(posedge clk);
    if (!job_ready) begin
      fail($sformatf("%s: watchdog, job not taken within 100000 cycles", name));
      return;
    end
    taken_at = cycle;
    job_valid <= 0;
    job_word  <= {JW{1'b1}};

    // abort after the given delay unless the job ends first
    aborted = 0;
    limit = cycle + 400_000 + 4 * longint'(j.e);
    offered_at = -1;
    while (!end_valid && cycle < limit) begin
      if (j.abort_after >= 0 && !aborted && cycle >= taken_at + j.abort_after) begin
        qm_abort_mask <= 8'(1) << current_queue;
        mask_cycle = cycle;
        if ($test$plusargs("trace")) $display("[%0d] abort mask raised", cycle);
        aborted = 1;
      end
      @(posedge clk);
      if (!end_valid) check(unit_busy, {name, ": unit_busy low while the job runs"});
    end
    if (!end_valid) begin
      fail($sformatf("%s: watchdog, no end within %0d cycles", name, limit - taken_at));
      return;
    end
    offered_at = cycle;

    check(reads_outstanding == 0, $sformatf(
          "%s: ended with %0d read beats outstanding", name, reads_outstanding));
    check(writes_outstanding == 0, $sformatf(
          "%s: ended with %0d writes unanswered", name, writes_outstanding));
    while (random_percent(
        50
    )) begin
      end_ready <= 0;
      @(posedge clk);
      check(end_valid, {name, ": end withdrawn"});
    end

    end_ready <= 1;
    @(posedge clk);
    while (!end_valid) @(posedge clk);
    end_ready <= 0;
    qm_abort_mask <= 0;

    // end report
    status = j.status;
    if (j.abort_after >= 0 && !aborted) status = 0;
    check_eq(name, "end handle", int'(end_handle), j.handle);
    check_eq(name, "end status", int'(end_status), status);
    check_eq(name, "end half-iterations", int'(end_half_iterations), 0);
    if (int'(end_status) == TF_STATUS_OK) begin
      check(end_cycles == 32'(offered_at - taken_at), $sformatf(
            "%s: end_cycles %0d, the end was offered %0d cycles after the job was taken",
            name,
            end_cycles,
            offered_at - taken_at
            ));
      job_cycles.push_back(longint'(end_cycles));
      job_latency.push_back(
          (first_read_beat - first_read_request) + (last_write_response - last_write_beat));
    end else check_eq(name, "end_cycles of a failed job", int'(end_cycles), 0);
    check(end_used_cycles == 32'(offered_at - taken_at), $sformatf(
          "%s: end_used_cycles %0d, the end was offered %0d cycles after the job was taken",
          name,
          end_used_cycles,
          offered_at - taken_at
          ));
    if (aborted)
      check(late_requests == 0, $sformatf(
            "%s: %0d requests issued after the abort", name, late_requests));

    // memory
    check(twice == 0, $sformatf("%s: %0d bytes written more than once", name, twice));
    if (status == TF_STATUS_OK) begin
      int wrong = 0;
      foreach (j.expected[i]) begin
        longint addr = longint'(j.output_addr) + i;
        if (!written.exists(addr) || written[addr] != j.expected[i]) begin
          if (wrong < 4)
            fail($sformatf(
                 "%s output byte %0d: got %s, expected 0x%02h",
                 name,
                 i,
                 written.exists(
                     addr
                 ) ? $sformatf(
                     "0x%02h", written[addr]
                 ) : "nothing",
                 j.expected[i]
                 ));
          wrong++;
        end
      end
      check(wrong == 0, $sformatf(
            "%s: %0d of %0d output bytes wrong", name, wrong, j.expected.size()));
      check(bytes_written == j.expected.size(), $sformatf(
            "%s: %0d bytes written, %0d expected", name, bytes_written, j.expected.size()));
    end else if (status == TF_STATUS_TABLE) begin
      check(write_requests == 0, $sformatf(
            "%s: %0d write requests of a TABLE job", name, write_requests));
    end else begin
      foreach (written[addr])
      check(addr >= longint'(j.output_addr) && addr < longint'(j.output_addr) + (j.e + 7) / 8,
            $sformatf("%s: byte 0x%010h written outside the output", name, addr));
    end

    $display("[%0d] %s: %s after %0d cycles, %0d read and %0d write requests", cycle, name,
             int'(end_status) == status ? "as expected" : "WRONG", offered_at - taken_at,
             read_requests, write_requests);
    @(posedge clk);
    check(!unit_busy, {name, ": unit_busy after the end was taken"});
    current = -1;
  endtask

  function automatic void check_eq(string name, string what, int got, int expected);
    check(got == expected, $sformatf("%s: %s %0d, expected %0d", name, what, got, expected));
  endfunction

  // Nothing is offered in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      check(!end_valid && !rd_req_valid && !wr_req_valid && !wr_valid,
            "valid output high in reset");
    end
  end

  initial begin
    string vectors;
    int cycle_limit;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 25;
    if (!$value$plusargs("latency=%d", latency_max)) latency_max = 60;
    if (!$value$plusargs("fixed_latency=%d", fixed_latency)) fixed_latency = 0;
    void'($urandom(seed));
    job_valid = 0;
    job_word = 0;
    end_ready = 0;
    qm_abort_mask = 0;
    if (!load(vectors)) begin
      $display("FAIL enc: no vectors");
      $finish;
    end

    #0.2 rst_n = 0;
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1;
    repeat (3) @(posedge clk);

    foreach (jobs[n]) begin
      run_job(n);
      repeat ($urandom_range(0, 5)) @(posedge clk);
    end

    // cycle bound of an OK job, plus the read and write latencies as measured
    if ($value$plusargs("cycle_limit=%d", cycle_limit)) begin
      foreach (job_cycles[n]) begin
        $display("cycles: job took %0d cycles, limit %0d + %0d of read and write latency",
                 job_cycles[n], cycle_limit, job_latency[n]);
        check(job_cycles[n] <= cycle_limit + job_latency[n], $sformatf(
              "job took %0d cycles, limit %0d + %0d", job_cycles[n], cycle_limit, job_latency[n]));
      end
      check(job_cycles.size() != 0, "no cycle count measured");
    end

    if (checks == 0) $display("FAIL enc seed=%0d: no checks", seed);
    else if (errors != 0)
      $display("FAIL enc seed=%0d: %0d errors in %0d checks", seed, errors, checks);
    else
      $display(
          "PASS enc seed=%0d: %0d jobs, %0d checks, %0d cycles", seed, jobs.size(), checks, cycle
      );
    $finish;
  end

endmodule
