// tf_rr against the model's streams and HARQ bytes, with a DMA client model
// and four fake engines
module tf_rr_tb;

  localparam MAX_JOBS = 48;
  localparam MAX_ENTRIES = 8964;
  localparam MAX_SOFT = 26976;
  localparam longint WINDOW_BASE = 64'h10_0000_0000;
  localparam longint WINDOW_SIZE = 64'h100_0000;
  localparam longint HARQ_BASE = 64'h20_0000_0000;
  localparam longint HARQ_SIZE = 64'h40_0000;
  localparam int JOB_DESC = 7;
  localparam int JOB_SETTINGS = 7 + 512;
  localparam int JOB_COLPERM = JOB_SETTINGS + 65;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  // power-on reset, asserted before the first edge
  initial rst_n = 1'b0;
  always #1 clk = !clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int            errors = 0;
  int            seed = 1;
  int            watchdog = 2000000;
  // with +read_limit=N the DMA model holds at most N read requests open, as
  // the credits of tf_dma do
  int            read_limit = 0;
  string         vectors;

  // DUT ports
  logic          cmd_valid = 1'b0;
  logic          cmd_ready;
  logic  [743:0] cmd_job = '0;
  logic  [  1:0] cmd_engine = '0;
  logic          cmd_slot = 1'b0;
  logic          cmd_cancel = 1'b0;
  logic          rd_req_valid;
  logic          rd_req_ready;
  logic  [  2:0] rd_req_queue;
  logic          rd_req_region;
  logic  [ 39:0] rd_req_addr;
  logic  [ 11:0] rd_req_beats;
  logic          rd_valid;
  logic          rd_ready;
  logic  [255:0] rd_data;
  logic          rd_last;
  logic  [  1:0] rd_status;
  logic          wr_req_valid;
  logic          wr_req_ready;
  logic  [  2:0] wr_req_queue;
  logic          wr_req_region;
  logic  [ 39:0] wr_req_addr;
  logic  [ 11:0] wr_req_beats;
  logic          wr_valid;
  logic          wr_ready;
  logic  [255:0] wr_data;
  logic  [ 31:0] wr_strb;
  logic          wr_last;
  logic          wr_resp_valid;
  logic          wr_resp_ready;
  logic  [  1:0] wr_resp_status;
  logic          dmp_in_valid;
  logic          dmp_in_ready;
  logic  [255:0] dmp_in_symbols;
  logic  [  2:0] dmp_in_count;
  logic  [  2:0] dmp_in_modulation;
  logic  [  1:0] dmp_in_correction;
  logic          dmp_in_last;
  logic          dmp_out_valid;
  logic          dmp_out_ready;
  logic  [319:0] dmp_out_llr;
  logic  [  5:0] dmp_out_count;
  logic          dmp_out_last;
  logic  [  3:0] load_valid;
  logic  [  3:0] load_ready;
  logic          load_slot;
  logic  [  2:0] load_bank;
  logic  [  7:0] load_word;
  logic  [191:0] load_data;
  logic  [  3:0] load_tail_valid;
  logic  [ 95:0] load_tail_data;
  logic  [  3:0] load_end_valid;
  logic          load_end_slot;
  logic  [  3:0] load_end_status;
  logic  [  7:0] abort_mask = '0;
  logic  [319:0] harq_base;

  always_comb begin
    for (int q = 0; q < 8; q++) harq_base[40*q+:40] = 40'(HARQ_BASE + q * HARQ_SIZE);
  end

  tf_rr dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cmd_valid         (cmd_valid),
      .cmd_ready         (cmd_ready),
      .cmd_job           (cmd_job),
      .cmd_engine        (cmd_engine),
      .cmd_slot          (cmd_slot),
      .cmd_cancel        (cmd_cancel),
      .rr_rd_req_valid   (rd_req_valid),
      .dma_rd_req_ready  (rd_req_ready),
      .rr_rd_req_queue   (rd_req_queue),
      .rr_rd_req_region  (rd_req_region),
      .rr_rd_req_addr    (rd_req_addr),
      .rr_rd_req_beats   (rd_req_beats),
      .dma_rd_valid      (rd_valid),
      .rr_rd_ready       (rd_ready),
      .dma_rd_data       (rd_data),
      .dma_rd_last       (rd_last),
      .dma_rd_status     (rd_status),
      .rr_wr_req_valid   (wr_req_valid),
      .dma_wr_req_ready  (wr_req_ready),
      .rr_wr_req_queue   (wr_req_queue),
      .rr_wr_req_region  (wr_req_region),
      .rr_wr_req_addr    (wr_req_addr),
      .rr_wr_req_beats   (wr_req_beats),
      .rr_wr_valid       (wr_valid),
      .dma_wr_ready      (wr_ready),
      .rr_wr_data        (wr_data),
      .rr_wr_strb        (wr_strb),
      .rr_wr_last        (wr_last),
      .dma_wr_resp_valid (wr_resp_valid),
      .rr_wr_resp_ready  (wr_resp_ready),
      .dma_wr_resp_status(wr_resp_status),
      .dmp_in_valid      (dmp_in_valid),
      .dmp_in_ready      (dmp_in_ready),
      .dmp_in_symbols    (dmp_in_symbols),
      .dmp_in_count      (dmp_in_count),
      .dmp_in_modulation (dmp_in_modulation),
      .dmp_in_correction (dmp_in_correction),
      .dmp_in_last       (dmp_in_last),
      .dmp_out_valid     (dmp_out_valid),
      .dmp_out_ready     (dmp_out_ready),
      .dmp_out_llr       (dmp_out_llr),
      .dmp_out_count     (dmp_out_count),
      .dmp_out_last      (dmp_out_last),
      .load_valid        (load_valid),
      .load_ready        (load_ready),
      .load_slot         (load_slot),
      .load_bank         (load_bank),
      .load_word         (load_word),
      .load_data         (load_data),
      .load_tail_valid   (load_tail_valid),
      .load_tail_data    (load_tail_data),
      .load_end_valid    (load_end_valid),
      .load_end_slot     (load_end_slot),
      .load_end_status   (load_end_status),
      // every job here is a QPP job, so the table verdicts are not looked at
      .eng_table_known   (8'hFF),
      .eng_table_ok      (8'hFF),
      .qm_abort_mask     (abort_mask),
      .qm_harq_base      (harq_base)
  );

  // jobs
  int job_count;
  string job_name[MAX_JOBS];
  int job_queue[MAX_JOBS], job_format[MAX_JOBS], job_harq[MAX_JOBS];
  int job_k[MAX_JOBS], job_f[MAX_JOBS], job_e[MAX_JOBS], job_k0[MAX_JOBS];
  longint job_in_addr[MAX_JOBS], job_in_off[MAX_JOBS], job_out_off[MAX_JOBS];
  int job_status[MAX_JOBS], job_action[MAX_JOBS], job_delay[MAX_JOBS];
  logic [31:0] job_colperm[MAX_JOBS][8];
  int job_in_bytes[MAX_JOBS], job_harq_bytes[MAX_JOBS];
  int job_f1[MAX_JOBS], job_f2[MAX_JOBS], job_qpp_ok[MAX_JOBS];
  int job_modulation[MAX_JOBS], job_correction[MAX_JOBS];
  int job_ready_high[MAX_JOBS];
  int job_fill_bound[MAX_JOBS];
  logic [23:0] expect_streams[MAX_JOBS][MAX_ENTRIES];
  logic [7:0] expect_soft[MAX_JOBS][MAX_SOFT];
  bit job_done[MAX_JOBS];
  bit job_issued[MAX_JOBS];
  int job_writes_open[MAX_JOBS];
  longint job_start[MAX_JOBS];

  // memory, and the model's LLRs of every symbol job at (job << 20) + m
  logic [7:0] mem[longint];
  logic [7:0] llr_table[longint];
  bit bus_error[longint];

  function automatic logic [7:0] mem_read(longint addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic longint harq_out_addr(int j);
    return HARQ_BASE + job_queue[j] * HARQ_SIZE + job_out_off[j];
  endfunction

  localparam MAX_INPUT = 1048576;
  logic [ 7:0] file_bytes  [  MAX_INPUT];
  logic [23:0] file_entries[MAX_ENTRIES];

  task automatic load_jobs();
    int fd, code;
    fd = $fopen({vectors, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open %s/jobs.txt", vectors);
    code = $fscanf(fd, "%d\n", job_count);
    for (int j = 0; j < job_count; j++) begin
      code = $fscanf(
          fd,
          "%s %d %d %d %d %d %d %d %h %h %h %d %d %d %h %h %h %h %h %h %h %h %d %d %d %d %d %d %d %d %d\n",
          job_name[j],
          job_queue[j],
          job_format[j],
          job_harq[j],
          job_k[j],
          job_f[j],
          job_e[j],
          job_k0[j],
          job_in_addr[j],
          job_in_off[j],
          job_out_off[j],
          job_status[j],
          job_action[j],
          job_delay[j],
          job_colperm[j][0],
          job_colperm[j][1],
          job_colperm[j][2],
          job_colperm[j][3],
          job_colperm[j][4],
          job_colperm[j][5],
          job_colperm[j][6],
          job_colperm[j][7],
          job_in_bytes[j],
          job_harq_bytes[j],
          job_f1[j],
          job_f2[j],
          job_qpp_ok[j],
          job_modulation[j],
          job_correction[j],
          job_ready_high[j],
          job_fill_bound[j]
      );
      if (code != 31) $fatal(1, "FAIL jobs.txt line %0d has %0d fields", j + 2, code);
      $readmemh($sformatf("%s/job%0d_streams.hex", vectors, j), file_entries, 0, job_k[j] + 3);

      // input bytes into the window
      if (job_in_bytes[j] != 0) begin
        $readmemh($sformatf("%s/job%0d_in.hex", vectors, j), file_bytes, 0, job_in_bytes[j] - 1);
      end
      for (int n = 0; n < job_in_bytes[j]; n++) mem[job_in_addr[j]+n] = file_bytes[n];
      if (job_format[j] == 2 && job_e[j] != 0) begin
        $readmemh($sformatf("%s/job%0d_llr.hex", vectors, j), file_bytes, 0, job_e[j] - 1);
        for (int n = 0; n < job_e[j]; n++) llr_table[(longint'(j)<<20)+n] = file_bytes[n];
      end
      if (job_action[j] == 3) begin
        bus_error[job_in_addr[j]+32*((job_in_bytes[j]/32)/2)] = 1'b1;
      end

      // HARQ input and a marked output area. A refused job gets neither,
      // because its areas may run past the partition.
      if (job_status[j] == 4 || job_status[j] == 5) continue;
      if (job_harq[j] == 1) begin
        $readmemh($sformatf("%s/job%0d_harq.hex", vectors, j), file_bytes, 0,
                  job_harq_bytes[j] - 1);
        for (int n = 0; n < job_harq_bytes[j]; n++) begin
          mem[HARQ_BASE+job_queue[j]*HARQ_SIZE+job_in_off[j]+n] = file_bytes[n];
        end
      end
      if (job_harq[j] != 0) begin
        if (job_status[j] == 0) begin
          $readmemh($sformatf("%s/job%0d_out.hex", vectors, j), file_bytes, 0,
                    job_harq_bytes[j] - 1);
          for (int n = 0; n < job_harq_bytes[j]; n++) expect_soft[j][n] = file_bytes[n];
        end
        for (int n = 0; n < job_harq_bytes[j] + 64; n++) mem[harq_out_addr(j)+n] = 8'h5a;
      end

      for (int n = 0; n < job_k[j] + 4; n++) expect_streams[j][n] = file_entries[n];
    end
    $fclose(fd);
  endtask

  // read side of the DMA client
  typedef struct {
    longint addr;
    int beats;
    bit ok;
    longint due;
  } request_t;
  request_t read_queue[$];
  request_t read_now;
  bit read_active = 1'b0;
  int read_beat = 0;
  int read_outstanding = 0;

  function automatic bit region_ok(bit region, int queue, longint addr, int beats);
    longint base, limit;
    base  = region ? HARQ_BASE + queue * HARQ_SIZE : WINDOW_BASE + queue * WINDOW_SIZE;
    limit = region ? base + HARQ_SIZE : base + WINDOW_SIZE;
    return beats > 0 && addr >= base && addr + 32 * beats <= limit;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_valid <= 1'b0;
    end else begin
      bit take_next;
      take_next = ($urandom % 4) != 0;
      if (rd_req_valid && rd_req_ready) begin
        request_t r;
        if (rd_req_addr[4:0] != 0) begin
          $display("FAIL read request address %h not beat aligned", rd_req_addr);
          errors++;
        end
        r.addr = longint'(rd_req_addr);
        r.beats = rd_req_beats;
        r.ok = region_ok(rd_req_region, rd_req_queue, r.addr, r.beats);
        r.due = cycle + 4 + $urandom % 60;
        read_queue.push_back(r);
        read_outstanding++;
      end

      if (rd_valid && rd_ready) begin
        read_beat++;
        if (rd_last) begin
          read_active = 1'b0;
          read_outstanding--;
        end
      end
      rd_req_ready <= take_next && (read_limit == 0 || read_outstanding < read_limit);

      if (!read_active && read_queue.size() != 0 && read_queue[0].due <= cycle) begin
        read_now = read_queue.pop_front();
        read_active = 1'b1;
        read_beat = 0;
      end

      // beats come with random gaps and hold once shown
      if (!(rd_valid && !rd_ready)) begin
        rd_valid <= 1'b0;
        if (read_active && ($urandom % 8) != 0) begin
          longint addr;
          addr = read_now.addr + 32 * read_beat;
          rd_valid  <= 1'b1;
          rd_last   <= !read_now.ok || (read_beat == read_now.beats - 1);
          rd_status <= !read_now.ok ? 2'd1 : bus_error.exists(addr) ? 2'd2 : 2'd0;
          for (int b = 0; b < 32; b++) rd_data[8*b+:8] <= read_now.ok ? mem_read(addr + b) : 8'h00;
        end
      end
    end
  end

  // write side of the DMA client
  typedef struct {
    longint addr;
    int beats;
    bit ok;
    int job;
  } write_t;
  write_t write_queue[$];
  int write_beat = 0;
  typedef struct {
    longint due;
    bit ok;
    int job;
  } response_t;
  response_t response_queue[$];
  int write_outstanding = 0;

  function automatic int write_owner(int queue, longint addr);
    for (int j = 0; j < job_count; j++) begin
      if (job_issued[j] && job_queue[j] == queue && addr >= harq_out_addr(
              j
          ) && addr < harq_out_addr(
              j
          ) + job_harq_bytes[j] + 32) begin
        return j;
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_ready  <= 1'b0;
      wr_ready      <= 1'b0;
      wr_resp_valid <= 1'b0;
    end else begin
      wr_req_ready <= ($urandom % 3) != 0;
      wr_ready <= (write_queue.size() != 0) && (($urandom % 5) != 0);

      if (wr_req_valid && wr_req_ready) begin
        write_t w;
        w.addr = longint'(wr_req_addr);
        w.beats = wr_req_beats;
        w.ok = region_ok(wr_req_region, wr_req_queue, w.addr, w.beats);
        w.job = write_owner(wr_req_queue, w.addr);
        if (wr_req_region != 1'b1 || w.job < 0) begin
          $display("FAIL write request at %h region %0d belongs to no job's HARQ output",
                   wr_req_addr, wr_req_region);
          errors++;
        end else if (!job_qpp_ok[w.job]) begin
          $display("FAIL %s: HARQ write request at %h for a QPP pair that is no permutation",
                   job_name[w.job], wr_req_addr);
          errors++;
          job_writes_open[w.job]++;
        end else begin
          job_writes_open[w.job]++;
        end
        write_queue.push_back(w);
        write_outstanding++;
      end

      if (wr_valid && wr_ready) begin
        if (write_queue.size() == 0) begin
          $display("FAIL write beat without a request");
          errors++;
        end else begin
          write_t w;
          w = write_queue[0];
          if (wr_last != (write_beat == w.beats - 1)) begin
            $display("FAIL wr_last %0d on beat %0d of %0d", wr_last, write_beat, w.beats);
            errors++;
          end
          if (w.ok) begin
            for (int b = 0; b < 32; b++) begin
              if (wr_strb[b]) mem[w.addr+32*write_beat+b] = wr_data[8*b+:8];
            end
          end
          if (write_beat == w.beats - 1) begin
            response_t r;
            r.due = cycle + 2 + $urandom % 40;
            r.ok  = w.ok;
            r.job = w.job;
            response_queue.push_back(r);
            void'(write_queue.pop_front());
            write_beat = 0;
          end else begin
            write_beat++;
          end
        end
      end

      if (wr_resp_valid && wr_resp_ready) begin
        response_t r;
        r = response_queue.pop_front();
        if (r.job >= 0) job_writes_open[r.job]--;
        write_outstanding--;
        wr_resp_valid <= 1'b0;
      end else if (!wr_resp_valid && response_queue.size() != 0 &&
                   response_queue[0].due <= cycle) begin
        wr_resp_valid  <= 1'b1;
        wr_resp_status <= response_queue[0].ok ? 2'd0 : 2'd1;
      end
    end
  end

  // Demapper model. Groups are checked against the job's symbols and answered
  // with the model's LLRs after a random latency. A job that stops early may
  // end with one group of one symbol and last, whose data is not checked.
  typedef struct {
    logic [319:0] llr;
    int count;
    bit last;
    longint due;
  } group_t;
  int symbol_jobs[$];
  int command_job = -1;
  int loaded_job = -1;
  int symbols_taken[MAX_JOBS];
  group_t demap_pipe[$];

  task automatic demap_group();
    group_t g;
    int j, b, total, left;
    bit normal;
    if (symbol_jobs.size() == 0) begin
      $display("FAIL demapper group with no symbol job loading");
      errors++;
      return;
    end

    j = symbol_jobs[0];
    b = job_modulation[j] + 1;
    total = job_in_bytes[j] / 8;
    left = total - symbols_taken[j];
    normal = (job_status[j] == 0 && job_action[j] == 0) || !(dmp_in_last && dmp_in_count == 1);

    if (dmp_in_modulation != 3'(job_modulation[j]) || dmp_in_correction != 2'(job_correction[j]))
    begin
      $display("FAIL %s: demapper settings %0d/%0d, expected %0d/%0d", job_name[j],
               dmp_in_modulation, dmp_in_correction, job_modulation[j], job_correction[j]);
      errors++;
    end

    for (int n = 0; n < 40; n++) g.llr[8*n+:8] = 8'($urandom);
    g.count = 2 * b * dmp_in_count;
    g.last  = dmp_in_last;
    g.due   = cycle + 3 + $urandom % 12;
    if (normal) begin
      if (dmp_in_count != 3'((left < 4) ? left : 4) || dmp_in_last != (left <= 4)) begin
        $display("FAIL %s: demapper group of %0d symbols last %0d with %0d left", job_name[j],
                 dmp_in_count, dmp_in_last, left);
        errors++;
      end
      for (int n = 0; n < dmp_in_count; n++) begin
        for (int k = 0; k < 8; k++) begin
          if (dmp_in_symbols[64*n+8*k+:8] !== mem_read(
                  job_in_addr[j] + 8 * (symbols_taken[j] + n) + k
              )) begin
            $display("FAIL %s: symbol %0d byte %0d is %h", job_name[j], symbols_taken[j] + n, k,
                     dmp_in_symbols[64*n+8*k+:8]);
            errors++;
          end
        end
        for (int m = 0; m < 2 * b; m++) begin
          g.llr[8*(2*b*n+m)+:8] = llr_table[(longint'(j)<<20)+2*b*(symbols_taken[j]+n)+m];
        end
      end
      symbols_taken[j] += dmp_in_count;
    end

    demap_pipe.push_back(g);
    if (dmp_in_last) void'(symbol_jobs.pop_front());
  endtask

  // A symbol job sends groups once its reads start, so one stopped before
  // then sends none.
  always @(posedge clk) begin
    if (cmd_valid && cmd_ready && !cmd_cancel) loaded_job <= command_job;
    if (dut.u_job.symbols_start && dut.u_job.fill_symbols && dut.u_job.geo_symbols != 0)
      symbol_jobs.push_back(loaded_job);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dmp_in_ready  <= 1'b0;
      dmp_out_valid <= 1'b0;
    end else begin
      dmp_in_ready <= ($urandom % 4) != 0;
      if (dmp_in_valid && dmp_in_ready) demap_group();
      if (!dmp_out_valid || dmp_out_ready) begin
        dmp_out_valid <= 1'b0;
        if (demap_pipe.size() != 0 && demap_pipe[0].due <= cycle && ($urandom % 4) != 0) begin
          group_t g;
          g = demap_pipe.pop_front();
          dmp_out_valid <= 1'b1;
          dmp_out_llr   <= g.llr;
          dmp_out_count <= 6'(g.count);
          dmp_out_last  <= g.last;
        end
      end
    end
  end

  // engines
  logic [191:0] slot_word[4][2][8][140];
  logic [95:0] slot_tail[4][2];
  int slot_job[4][2];
  bit slot_busy[4][2];

  // A job marked ready=high drains with load_ready held high. Its first word
  // must then leave six cycles after the drain start and the others one per
  // cycle, so the drain takes 8 ceil(M / 8) + 6 cycles up to the tail.
  longint drain_begin;
  int drain_job = -1;
  bit show_drains;
  initial show_drains = $test$plusargs("passes");

  always @(posedge clk) begin
    if (dut.drain_start) begin
      drain_begin <= cycle;
      drain_job   <= slot_job[dut.drain_engine][dut.drain_slot];
    end
    // action 4 aborts the queue some cycles into the job's drain
    if (drain_job >= 0 && job_action[drain_job] == 4 && !job_done[drain_job] &&
        cycle == drain_begin + job_delay[drain_job]) begin
      abort_mask[job_queue[drain_job]] <= 1'b1;
    end

    if (|load_tail_valid && drain_job >= 0) begin
      int j, expected;
      j = drain_job;
      expected = 8 * ((job_k[j] / 8 + 7) / 8) + 6;
      if (job_ready_high[j]) begin
        $display("drain of %s: %0d cycles from start to tail (8 ceil(M / 8) + 6 = %0d), %s",
                 job_name[j], cycle - drain_begin, expected, "load_ready high");
      end else if (show_drains) begin
        $display("drain of %s: %0d cycles from start to tail (8 ceil(M / 8) + 6 = %0d)",
                 job_name[j], cycle - drain_begin, expected);
      end
      if (job_ready_high[j] && cycle - drain_begin != expected) begin
        $display("FAIL %s: drain took %0d cycles with load_ready high, expected %0d", job_name[j],
                 cycle - drain_begin, expected);
        errors++;
      end
    end
  end

  always @(posedge clk) begin
    for (int e = 0; e < 4; e++) begin
      load_ready[e] <= (($urandom % 4) != 0) ||
          (dut.drain_state != 0 && slot_job[dut.drain_engine][dut.drain_slot] >= 0 &&
           job_ready_high[slot_job[dut.drain_engine][dut.drain_slot]] != 0);
    end
    if (rst_n) begin
      if ($countones(
              load_valid
          ) > 1 || $countones(
              load_tail_valid
          ) > 1 || $countones(
              load_end_valid
          ) > 1) begin
        $display("FAIL load valids of several engines in one cycle");
        errors++;
      end
      for (int e = 0; e < 4; e++) begin
        if (load_valid[e] && load_ready[e])
          slot_word[e][load_slot][load_bank][load_word] = load_data;
        if (load_tail_valid[e]) slot_tail[e][load_slot] = load_tail_data;
        if (load_end_valid[e]) finish_job(e, load_end_slot, load_end_status);
      end
    end
  end

  task automatic finish_job(int e, int s, logic [3:0] status);
    int j, m, mismatches;
    j = slot_job[e][s];
    if (!slot_busy[e][s] || j < 0 || job_action[j] == 2) begin
      $display("FAIL load end on engine %0d slot %0d with no job waiting", e, s);
      errors++;
      return;
    end

    mismatches = 0;
    if (status != job_status[j]) begin
      $display("FAIL %s: load end status %0d, expected %0d", job_name[j], status, job_status[j]);
      errors++;
    end
    if (job_writes_open[j] != 0) begin
      $display("FAIL %s: load end with %0d HARQ writes unanswered", job_name[j],
               job_writes_open[j]);
      errors++;
    end
    if (status == 0 && job_status[j] == 0) begin
      m = job_k[j] / 8;
      for (int k = 0; k < job_k[j]; k++) begin
        logic [23:0] got;
        got = slot_word[e][s][k/m][(k%m)/8][24*((k%m)%8)+:24];
        if (got !== expect_streams[j][k]) begin
          if (mismatches < 5) begin
            $display("FAIL %s: entry %0d {d2,d1,d0} %h, expected %h", job_name[j], k, got,
                     expect_streams[j][k]);
          end
          mismatches++;
        end
      end
      for (int t = 0; t < 4; t++) begin
        if (slot_tail[e][s][24*t+:24] !== expect_streams[j][job_k[j]+t]) begin
          $display("FAIL %s: tail %0d %h, expected %h", job_name[j], t, slot_tail[e][s][24*t+:24],
                   expect_streams[j][job_k[j]+t]);
          mismatches++;
        end
      end
      if (job_harq[j] != 0) begin
        for (int n = 0; n < job_harq_bytes[j] + 64; n++) begin
          logic [7:0] got, want;
          got  = mem_read(harq_out_addr(j) + n);
          want = (n < job_harq_bytes[j] && job_qpp_ok[j]) ? expect_soft[j][n] : 8'h5a;
          if (got !== want) begin
            if (mismatches < 10) begin
              $display("FAIL %s: HARQ output byte %0d is %h, expected %h", job_name[j], n, got,
                       want);
            end
            mismatches++;
          end
        end
      end
      errors += mismatches;
    end
    $display(
        "%s: load end status %0d after %0d cycles (command at %0d, end at %0d), %0d mismatches",
        job_name[j], status, cycle - job_start[j], job_start[j], cycle, mismatches);

    job_done[j] = 1'b1;
    slot_busy[e][s] = 1'b0;
    if (job_action[j] == 1 || job_action[j] == 4) abort_mask[job_queue[j]] <= 1'b0;
  endtask

  function automatic logic [743:0] job_word(int j);
    logic [743:0] word;
    logic [ 31:0] desc [16];
    word = '0;
    for (int w = 0; w < 16; w++) desc[w] = 32'd0;

    desc[0]   = (job_format[j] << 5) | (job_modulation[j] << 8) | (job_harq[j] << 11);
    desc[1]   = job_k[j] | (job_f[j] << 16);
    desc[2]   = job_e[j];
    desc[3]   = job_k0[j];
    desc[4]   = job_f1[j] | (job_f2[j] << 16);
    desc[6]   = job_in_addr[j][31:0] & 32'hffffffe0;
    desc[7]   = {24'd0, job_in_addr[j][39:32]};
    desc[14]  = job_in_off[j][31:0];
    desc[15]  = job_out_off[j][31:0];

    word[6:0] = {3'(job_queue[j]), 4'(j % 16)};
    for (int w = 0; w < 16; w++) word[JOB_DESC+32*w+:32] = desc[w];
    word[JOB_SETTINGS+:2] = 2'(job_correction[j]);
    for (int c = 0; c < 32; c++) word[JOB_COLPERM+5*c+:5] = job_colperm[j][c/4][8*(c%4)+:5];
    return word;
  endfunction

  // inputs change on the falling edge, so the handshake is seen at the rising one
  task automatic send_command(logic [743:0] word, int e, int s, bit cancel);
    @(negedge clk);
    cmd_valid  = 1'b1;
    cmd_job    = word;
    cmd_engine = 2'(e);
    cmd_slot   = 1'(s);
    cmd_cancel = cancel;
    #0;
    while (!cmd_ready) @(negedge clk);
    @(negedge clk);
    cmd_valid  = 1'b0;
    cmd_cancel = 1'b0;
  endtask

  // abort a job some cycles after its command
  task automatic abort_later(int j);
    repeat (job_delay[j]) @(posedge clk);
    if (!job_done[j]) abort_mask[job_queue[j]] <= 1'b1;
  endtask

  initial begin
    int next_slot;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("read_limit=%d", read_limit));
    debug = $test$plusargs("debug");
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "FAIL no +vectors=");
    void'($urandom(seed));

    for (int e = 0; e < 4; e++) for (int s = 0; s < 2; s++) slot_job[e][s] = -1;
    load_jobs();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    next_slot = 0;
    for (int j = 0; j < job_count; j++) begin
      int e, s;
      // next free slot in turn
      forever begin
        e = next_slot / 2;
        s = next_slot % 2;
        next_slot = (next_slot + 1) % 8;
        if (!slot_busy[e][s]) break;
        @(posedge clk);
      end

      slot_busy[e][s] = 1'b1;
      slot_job[e][s]  = j;
      for (int b = 0; b < 8; b++) for (int w = 0; w < 140; w++) slot_word[e][s][b][w] = 'x;
      slot_tail[e][s] = 'x;
      job_issued[j]   = 1'b1;
      job_start[j]    = cycle;

      command_job = j;
      send_command(job_word(j), e, s, 1'b0);

      if (job_action[j] == 1) begin
        fork
          abort_later(j);
        join_none
      end
      if (job_action[j] == 2) begin
        repeat (job_delay[j]) @(posedge clk);
        send_command('0, e, s, 1'b1);
        job_done[j] = 1'b1;
      end
    end

    // every job ends, and nothing is left open afterwards
    forever begin
      bit all_done;
      all_done = 1'b1;
      for (int j = 0; j < job_count; j++) all_done &= job_done[j];
      if (all_done) break;
      @(posedge clk);
    end

    repeat (300) @(posedge clk);
    if (read_outstanding != 0 || read_queue.size() != 0 || read_active) begin
      $display("FAIL %0d read requests still open at the end", read_outstanding);
      errors++;
    end
    if (symbol_jobs.size() != 0 || demap_pipe.size() != 0 || dmp_out_valid) begin
      $display("FAIL %0d symbol jobs and %0d demapper groups still open at the end",
               symbol_jobs.size(), demap_pipe.size() + dmp_out_valid);
      errors++;
    end
    if (write_outstanding != 0) begin
      $display("FAIL %0d write requests still open at the end", write_outstanding);
      errors++;
    end

    if (errors == 0) $display("PASS tf_rr: %0d jobs against the model", job_count);
    else $display("FAIL tf_rr: %0d errors", errors);
    $finish;
  end

  logic [3:0] last_fill_state = 0;
  bit debug = 0;
  always @(posedge clk) begin
    if (debug && dut.u_job.fill_state != last_fill_state)
      $display(
          "%0d fill state %0d pass %0d cancelled %0d drain %0d",
          cycle,
          dut.u_job.fill_state,
          dut.u_job.pass_kind,
          dut.u_job.fill_cancelled,
          dut.drain_state
      );
    if (debug && cmd_valid && cmd_cancel)
      $display(
          "%0d cancel e %0d s %0d ready %0d match %0d/%0d",
          cycle,
          cmd_engine,
          cmd_slot,
          cmd_ready,
          dut.u_job.cmd_match_fill,
          dut.cmd_match_drain
      );
    if (debug && rd_req_valid && rd_req_ready)
      $display(
          "%0d read request %h beats %0d region %0d",
          cycle,
          rd_req_addr,
          rd_req_beats,
          rd_req_region
      );
    if (debug && rd_valid && rd_ready && (rd_last || rd_status != 0))
      $display("%0d read beat last %0d status %0d", cycle, rd_last, rd_status);
    last_fill_state <= dut.u_job.fill_state;
  end

  // fill pass lengths, shown with +passes
  bit show_passes;
  longint pass_begin = 0;
  int pass_windows = 0;
  longint qpp_begin = 0;
  longint fold_begin = 0;
  int fold_values = 0;
  initial show_passes = $test$plusargs("passes");
  always @(posedge clk) begin
    if (dut.u_job.pass_start) begin
      pass_begin   <= cycle;
      pass_windows <= 0;
    end else if (dut.u_fill.issue && !dut.u_fill.issue_end) begin
      pass_windows <= pass_windows + 1;
    end
    if (dut.u_job.qpp_start) qpp_begin <= cycle;
    if (show_passes && dut.u_job.qpp_done)
      $display(
          "QPP check: %0d cycles, permutation %0d", cycle - qpp_begin, dut.u_job.qpp_permutation
      );
    if (dut.u_fill.u_fold.fold_start && !dut.u_fill.stop) begin
      fold_begin  <= cycle;
      fold_values <= dut.u_fill.u_fold.fold_count;
    end
    if (show_passes && dut.u_fill.u_fold.fold_done)
      $display("fold: %0d values in %0d cycles", fold_values, cycle - fold_begin + 1);
    if (show_passes && dut.fill_pass_done)
      $display(
          "fill pass %0d: %0d windows in %0d cycles",
          dut.u_job.pass_kind,
          pass_windows,
          cycle - pass_begin
      );
  end

  // Fill time of each job, from its command to the hand-off, against the
  // bound of the vectors.
  int fill_job = -1;
  longint fill_begin = 0;
  logic [3:0] fill_state_before = 0;
  always @(posedge clk) begin
    fill_state_before <= dut.u_job.fill_state;
    if (dut.u_job.cmd_load) begin
      fill_job   <= command_job;
      fill_begin <= cycle;
    end
    if (fill_job >= 0 && dut.u_job.fill_state == 4'd9 && fill_state_before != 4'd9) begin
      if (job_fill_bound[fill_job] != 0 || show_passes) begin
        $display("fill of %s: %0d cycles (bound %0d)", job_name[fill_job], cycle - fill_begin,
                 job_fill_bound[fill_job]);
      end
      if (job_fill_bound[fill_job] != 0 && cycle - fill_begin > job_fill_bound[fill_job]) begin
        $display("FAIL %s: fill of %0d cycles over its bound of %0d", job_name[fill_job],
                 cycle - fill_begin, job_fill_bound[fill_job]);
        errors++;
      end
    end
  end

  always @(posedge clk) begin
    if (cycle > watchdog) begin
      $display("FAIL tf_rr: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

endmodule
