// tf_out against four fake engines with random results and a DMA write-port
// model with random latency, refusals and bus errors
module tf_out_tb;

  `include "tf_defs.vh"

  localparam ENGINES = 4;
  localparam JW = 744;

  int seed;
  int jobs_per_engine;
  int error_rate;
  // perf: a DMA port that is always ready and answers after 100 cycles, no
  // errors or aborts, and the read time of every job checked
  bit perf;
  int read_overshoot = 0;
  int errors = 0;
  int cycle = 0;

  bit clk = 0;
  bit rst_n = 1;
  // power-on reset, asserted before the first edge
  initial rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT inputs, changed with nonblocking assignments
  logic [   ENGINES-1:0] res_valid;
  logic [ENGINES*JW-1:0] res_job;
  logic [ ENGINES*4-1:0] res_status;
  logic [ ENGINES*5-1:0] res_half_iterations;
  logic [ENGINES*32-1:0] res_cycles;
  logic [ENGINES*64-1:0] res_hard_data;
  logic [ENGINES*128-1:0] res_llr_data;
  logic                  dma_wr_req_ready;
  logic                  dma_wr_ready;
  logic                  dma_wr_resp_valid;
  logic [           1:0] dma_wr_resp_status;
  logic                  end_ready;
  logic [   ENGINES-1:0] res_release_wait;
  logic [           7:0] qm_abort_mask;

  wire  [   ENGINES-1:0] res_ready;
  wire  [           7:0] res_hard_addr;
  wire  [           9:0] res_llr_addr;
  wire  [   ENGINES-1:0] res_release;
  wire                   out_wr_req_valid;
  wire  [           2:0] out_wr_req_queue;
  wire                   out_wr_req_region;
  wire  [          39:0] out_wr_req_addr;
  wire  [          11:0] out_wr_req_beats;
  wire                   out_wr_valid;
  wire  [         255:0] out_wr_data;
  wire  [          31:0] out_wr_strb;
  wire                   out_wr_last;
  wire                   out_wr_resp_ready;
  wire                   end_valid;
  wire  [           6:0] end_handle;
  wire  [           3:0] end_status;
  wire  [           4:0] end_half_iterations;
  wire  [          31:0] end_cycles;
  wire  [          31:0] end_used_cycles;

  tf_out dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .res_valid          (res_valid),
      .res_ready          (res_ready),
      .res_job            (res_job),
      .res_status         (res_status),
      .res_half_iterations(res_half_iterations),
      .res_cycles         (res_cycles),
      .res_hard_addr      (res_hard_addr),
      .res_hard_data      (res_hard_data),
      .res_llr_addr       (res_llr_addr),
      .res_llr_data       (res_llr_data),
      .res_release        (res_release),
      .res_release_wait   (res_release_wait),
      .out_wr_req_valid   (out_wr_req_valid),
      .dma_wr_req_ready   (dma_wr_req_ready),
      .out_wr_req_queue   (out_wr_req_queue),
      .out_wr_req_region  (out_wr_req_region),
      .out_wr_req_addr    (out_wr_req_addr),
      .out_wr_req_beats   (out_wr_req_beats),
      .out_wr_valid       (out_wr_valid),
      .dma_wr_ready       (dma_wr_ready),
      .out_wr_data        (out_wr_data),
      .out_wr_strb        (out_wr_strb),
      .out_wr_last        (out_wr_last),
      .dma_wr_resp_valid  (dma_wr_resp_valid),
      .out_wr_resp_ready  (out_wr_resp_ready),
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

  // Jobs of the fake engines

  typedef struct {
    int engine;
    int queue;
    int entry;
    int k;
    int status;
    int half;
    int cycles;
    bit export_llr;
    longint hard_address;
    longint llr_address;
    bit hard[];
    byte llr[];
    int error_kind;
    bit error_injected;
    int error_cycle;
    int requests_after_error;
    int outstanding;
    int bytes_written;
    bit released;
    int taken_cycle;
    int released_cycle;
    int wait_cycles;
  } job_t;

  job_t jobs[$];
  bit qm_abort_seen[8];
  int abort_timer = 0;
  int engine_next[ENGINES];
  int engine_current[ENGINES];
  bit engine_held[ENGINES];
  int engine_gap[ENGINES];
  int jobs_done = 0;
  // jobs taken and not yet ended, oldest first
  int inflight[$];

  function automatic logic [JW-1:0] job_word(int id);
    logic [JW-1:0] word;
    word = '0;
    word[6:0] = {jobs[id].queue[2:0], jobs[id].entry[3:0]};
    word[7+TF_D0_EXPORT_BIT] = jobs[id].export_llr;
    word[7+32*TF_DW_K+:14] = jobs[id].k[13:0];
    word[7+32*TF_DW_TAG+:32] = id;
    word[7+32*TF_DW_OUT_LO+:32] = {jobs[id].hard_address[31:5], 5'd0};
    word[7+32*TF_DW_OUT_HI+:8] = jobs[id].hard_address[39:32];
    word[7+32*TF_DW_LLR_LO+:32] = {jobs[id].llr_address[31:5], 5'd0};
    word[7+32*TF_DW_LLR_HI+:8] = jobs[id].llr_address[39:32];
    return word;
  endfunction

  function automatic bit has_data(int status);
    return status == TF_STATUS_OK || status == TF_STATUS_CRC_FAIL;
  endfunction

  function automatic void make_job(int engine);
    job_t job;
    int   pick;
    job.engine = engine;
    job.queue = $urandom_range(0, 7);
    job.entry = $urandom_range(0, 15);

    pick = $urandom_range(0, 9);
    // small and odd sizes often, so that sub-blocks shorter than a beat and
    // unaligned sub-block offsets are covered
    if (pick < 3) job.k = 8 * $urandom_range(5, 40);
    else if (pick < 5) job.k = 8 * 768;
    else if (pick == 5) job.k = TF_K_MAX;
    else job.k = 8 * $urandom_range(5, 1120);

    pick = $urandom_range(0, 15);
    job.status = pick < 9 ? TF_STATUS_OK : pick < 12 ? TF_STATUS_CRC_FAIL :
        pick == 12 ? TF_STATUS_TABLE : pick == 13 ? TF_STATUS_WINDOW :
        pick == 14 ? TF_STATUS_HARQ : TF_STATUS_ABORTED;
    job.half = $urandom_range(1, 30);
    job.cycles = $urandom_range(100, 20000);
    job.export_llr = $urandom_range(0, 1);
    if (perf) begin
      job.status = TF_STATUS_OK;
      job.export_llr = $urandom_range(0, 3) != 0;
    end

    job.hard_address = (longint'($urandom_range(1, 255)) << 32) |
        (longint'($urandom()) & 64'h7fff_ffe0);
    job.llr_address = job.hard_address ^ 64'h80_0000_0000 ^ (longint'($urandom_range(0, 15)) << 20);
    job.llr_address[4:0] = 5'd0;

    job.hard = new[job.k];
    job.llr = new[job.k];
    foreach (job.hard[index]) job.hard[index] = $urandom_range(0, 1);
    foreach (job.llr[index]) job.llr[index] = byte'($urandom_range(0, 255));
    job.error_kind = ($urandom_range(1, 100) <= error_rate && !perf) ? $urandom_range(1, 2) : 0;
    job.error_injected = 0;
    job.error_cycle = -1;
    job.requests_after_error = 0;
    job.outstanding = 0;
    job.bytes_written = 0;
    job.released = 0;
    job.taken_cycle = -1;
    job.released_cycle = -1;
    job.wait_cycles = 0;
    jobs.push_back(job);
  endfunction

  // Engine side

  int release_count[$];
  int read_errors = 0;

  // The engine enables its LLR RAMs at the pair address in every cycle in
  // which it offers or holds a result with data.
  localparam LLR_PAIRS = TF_SUBBLOCK_MAX / 2;

  task automatic engine_step();
    for (int engine = 0; engine < ENGINES; engine++) begin
      bit held = engine_held[engine] || (res_valid[engine] && has_data(res_status[4*engine+:4]));
      if (held && res_llr_addr >= LLR_PAIRS) begin
        fail($sformatf("LLR pair address %0d past the depth of %0d while engine %0d holds",
                       res_llr_addr, LLR_PAIRS, engine));
      end
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      int id = engine_current[engine];
      // accepted this cycle
      if (res_valid[engine] && res_ready[engine]) begin
        // results are read one job at a time
        foreach (inflight[index]) begin
          if (has_data(jobs[inflight[index]].status) && !jobs[inflight[index]].released) begin
            fail($sformatf("job %0d taken before job %0d is released", id, inflight[index]));
          end
        end
        inflight.push_back(id);
        jobs[id].taken_cycle = cycle;
        engine_held[engine] = has_data(jobs[id].status);
        if (!engine_held[engine]) begin
          engine_current[engine] = -1;
          engine_gap[engine] = $urandom_range(0, 10);
        end
      end
      // the next job of the engine waits for the held copy, which the job
      // holding it pays for
      if (res_release_wait[engine] && id >= 0) jobs[id].wait_cycles++;
      if (res_release[engine]) begin
        if (!engine_held[engine]) begin
          fail($sformatf("release of engine %0d that holds no result", engine));
        end else begin
          jobs[id].released = 1;
          jobs[id].released_cycle = cycle;
          if (perf) check_read_time(id);
          engine_held[engine] = 0;
          engine_current[engine] = -1;
          engine_gap[engine] = $urandom_range(0, 10);
        end
      end
    end
  endtask

  // Reads of 16 LLRs a cycle, or of 64 hard decisions a cycle without
  // export, and at most five cycles more from the take to the release, for
  // a job taken with the row ring empty
  localparam READ_PIPELINE = 5;

  task automatic check_read_time(int id);
    int steps = jobs[id].k / 8;
    int reads = jobs[id].export_llr ? (steps + 1) / 2 : (steps + 7) / 8;
    int taken = jobs[id].released_cycle - jobs[id].taken_cycle;
    if (taken - reads > read_overshoot) read_overshoot = taken - reads;
    if (taken > reads + READ_PIPELINE) begin
      fail($sformatf("job %0d (K %0d, export %0d) released %0d cycles after its take, %0d reads",
                     id, jobs[id].k, jobs[id].export_llr, taken, reads));
    end
  endtask

  task automatic engine_drive();
    // perf offers one job at a time, so that every job finds tf_out empty
    bit busy = inflight.size() != 0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      busy |= engine_current[engine] >= 0 || engine_held[engine];
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      int id;
      if (engine_current[engine] < 0 && !engine_held[engine] && !(perf && busy)) begin
        if (engine_gap[engine] > 0) begin
          engine_gap[engine]--;
        end else if (engine_next[engine] < jobs_per_engine) begin
          make_job(engine);
          engine_current[engine] = jobs.size() - 1;
          engine_next[engine]++;
          busy = 1;
        end
      end
      id = engine_current[engine];
      res_valid[engine] <= id >= 0 && !engine_held[engine];
      res_release_wait[engine] <= id >= 0 && has_data(jobs[id].status) &&
          $urandom_range(0, 3) == 0;
      if (id >= 0) begin
        res_job[JW*engine+:JW] <= job_word(id);
        res_status[4*engine+:4] <= jobs[id].status[3:0];
        res_half_iterations[5*engine+:5] <= jobs[id].half[4:0];
        res_cycles[32*engine+:32] <= jobs[id].cycles;
        // reads of the held copy, one cycle later. A pair address gives steps
        // 2p and 2p + 1 of every sub-block.
        if (has_data(jobs[id].status)) begin
          logic [63:0] word = '0;
          logic [127:0] pair = '0;
          int steps = jobs[id].k / 8;
          for (int bit_index = 0; bit_index < 64; bit_index++) begin
            int position = 64 * res_hard_addr + bit_index;
            if (position < jobs[id].k) word[bit_index] = jobs[id].hard[position];
          end
          for (int half = 0; half < 2; half++) begin
            int step = 2 * res_llr_addr + half;
            for (int sub_block = 0; sub_block < 8; sub_block++) begin
              if (step < steps) begin
                pair[64*half+8*sub_block+:8] = jobs[id].llr[sub_block*steps+step];
              end else begin
                pair[64*half+8*sub_block+:8] = 8'($urandom);
              end
            end
          end
          res_hard_data[64*engine+:64] <= word;
          res_llr_data[128*engine+:128] <= pair;
        end
      end
    end
  endtask

  // DMA write-port model

  typedef struct {
    longint address;
    int beats;
    int queue;
    int status;
    int job;
  } request_t;

  request_t requests[$];
  int beats_taken = 0;
  typedef struct {
    int due;
    int status;
    int job;
  } response_t;
  response_t responses[$];
  int last_due = 0;
  byte memory[longint];
  int request_valid_since = -1;
  int data_stall = 0;

  // the in-flight job whose hard or LLR area holds the address
  function automatic int owner(longint address);
    foreach (inflight[index]) begin
      job_t job = jobs[inflight[index]];
      if (address >= job.hard_address && address < job.hard_address + job.k / 8) begin
        return inflight[index];
      end
      if (job.export_llr && address >= job.llr_address && address < job.llr_address + job.k) begin
        return inflight[index];
      end
    end
    return -1;
  endfunction

  task automatic dma_step();
    if (out_wr_req_valid && request_valid_since < 0) request_valid_since = cycle;
    if (out_wr_req_valid && dma_wr_req_ready) begin
      request_t request;
      int id = owner(out_wr_req_addr);
      request.address = out_wr_req_addr;
      request.beats   = out_wr_req_beats;
      request.queue   = out_wr_req_queue;
      request.status  = TF_DMA_STATUS_OK;
      request.job     = id;
      if (id < 0) begin
        fail($sformatf("write request at %0h outside the areas of the jobs in tf_out",
                       out_wr_req_addr));
      end else begin
        if (!has_data(jobs[id].status)) fail($sformatf("job %0d without results writes", id));
        if (out_wr_req_queue != jobs[id].queue[2:0]) fail("write request of the wrong queue");
        if (out_wr_req_region != TF_DMA_REGION_WINDOW) fail("write request outside the window");
        // the chosen error hits one request of the job, early on
        if (jobs[id].error_kind != 0 && !jobs[id].error_injected && $urandom_range(0, 2) == 0) begin
          request.status = jobs[id].error_kind == 1 ? TF_DMA_STATUS_REGION : TF_DMA_STATUS_BUS;
          jobs[id].error_injected = 1;
        end
        if (jobs[id].error_cycle >= 0 && request_valid_since > jobs[id].error_cycle + 1) begin
          jobs[id].requests_after_error++;
        end
        jobs[id].outstanding++;
      end
      requests.push_back(request);
      request_valid_since = -1;
    end
    if (out_wr_valid && dma_wr_ready) begin
      if (requests.size() == 0) begin
        fail("write beat ahead of its request");
      end else begin
        request_t request = requests[0];
        if (out_wr_last != (beats_taken + 1 == request.beats)) fail("wr_last misplaced");
        if (request.status != TF_DMA_STATUS_REGION && request.job >= 0) begin
          for (int byte_index = 0; byte_index < 32; byte_index++) begin
            if (out_wr_strb[byte_index]) begin
              longint address = request.address + 32 * beats_taken + byte_index;
              if (owner(address) != request.job) begin
                fail($sformatf("job %0d writes byte %0h outside its areas", request.job, address));
              end
              if (memory.exists(address)) fail($sformatf("byte %0h written twice", address));
              memory[address] = out_wr_data[8*byte_index+:8];
              jobs[request.job].bytes_written++;
            end
          end
        end
        beats_taken++;
        if (out_wr_last) begin
          response_t response;
          beats_taken = 0;
          void'(requests.pop_front());
          response.due = cycle + (perf ? 100 : $urandom_range(2, 60));
          if (response.due < last_due) response.due = last_due;
          last_due = response.due;
          response.status = request.status;
          response.job = request.job;
          responses.push_back(response);
        end
      end
    end
    if (dma_wr_resp_valid && out_wr_resp_ready) begin
      int id = responses[0].job;
      if (id >= 0) begin
        if (responses[0].status != TF_DMA_STATUS_OK && jobs[id].error_cycle < 0) begin
          jobs[id].error_cycle = cycle;
        end
        jobs[id].outstanding--;
      end
      void'(responses.pop_front());
    end
  endtask

  task automatic dma_drive();
    if (perf) begin
      dma_wr_req_ready <= 1'b1;
      dma_wr_ready <= requests.size() > 0;
      dma_wr_resp_valid <= responses.size() > 0 && responses[0].due <= cycle;
      dma_wr_resp_status <= TF_DMA_STATUS_OK;
      return;
    end
    // now and then a long stall of the data port, which fills the row ring
    if (data_stall > 0) data_stall--;
    else if ($urandom_range(0, 2999) == 0) data_stall = $urandom_range(200, 1500);
    dma_wr_req_ready <= $urandom_range(0, 3) != 0;
    dma_wr_ready <= requests.size() > 0 && $urandom_range(0, 4) != 0 && data_stall == 0;
    dma_wr_resp_valid <= responses.size() > 0 && responses[0].due <= cycle;
    dma_wr_resp_status <= responses.size() > 0 ? responses[0].status[1:0] : 2'd0;
  endtask

  // End reports, checked against the job and the memory image

  int status_count[16];

  task automatic end_step();
    if (end_valid && end_ready) begin
      int   id;
      job_t job;
      int   expected;
      bit   clean;
      if (inflight.size() == 0) begin
        fail("end report without a job");
        return;
      end
      // ends come in the order the jobs were taken
      id  = inflight.pop_front();
      job = jobs[id];
      if (end_handle != {job.queue[2:0], job.entry[3:0]})
        fail($sformatf("job %0d wrong handle", id));
      if (job.outstanding != 0)
        fail($sformatf("job %0d ended with %0d writes outstanding", id, job.outstanding));
      if (has_data(job.status) && !job.released)
        fail($sformatf("job %0d ended before its release", id));
      expected = job.status;
      if (has_data(job.status) && job.error_injected) begin
        expected = job.error_kind == 1 ? TF_STATUS_WINDOW : TF_STATUS_BUS;
      end
      // an abort may stop a job with data, which then ends ABORTED
      if (end_status == TF_STATUS_ABORTED && has_data(job.status) && qm_abort_seen[job.queue]) begin
        expected = TF_STATUS_ABORTED;
      end
      if (end_status != expected[3:0]) begin
        fail($sformatf("job %0d ended with status %0d, expected %0d", id, end_status, expected));
      end
      clean = has_data(expected);
      if (end_half_iterations != (clean ? job.half[4:0] : 5'd0) ||
          end_cycles != (clean ? job.cycles + job.wait_cycles : 0)) begin
        fail($sformatf("job %0d half-iterations or cycles wrong", id));
      end
      // the used cycles count whatever the status
      if (end_used_cycles != job.cycles + job.wait_cycles) begin
        fail($sformatf("job %0d used %0d cycles, expected %0d", id, end_used_cycles,
                       job.cycles + job.wait_cycles));
      end
      if (!has_data(job.status) && job.bytes_written != 0) begin
        fail($sformatf("job %0d without results wrote %0d bytes", id, job.bytes_written));
      end
      if (clean) check_memory(id);
      if (expected == TF_STATUS_WINDOW || expected == TF_STATUS_BUS) begin
        if (job.requests_after_error != 0) begin
          fail($sformatf("job %0d issued %0d requests after its error", id,
                         job.requests_after_error));
        end
      end
      status_count[end_status]++;
      forget_memory(id);
      jobs_done++;
    end
  endtask

  // Packing written apart from the RTL. Bit k goes to bit k mod 8 of byte
  // k div 8, and the LLRs are in natural order.
  task automatic check_memory(int id);
    job_t job = jobs[id];
    int   bytes = job.k / 8;
    int   expected_size = bytes + (job.export_llr ? job.k : 0);
    for (int byte_index = 0; byte_index < bytes; byte_index++) begin
      logic [7:0] value = '0;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        value[bit_index] = job.hard[8*byte_index+bit_index];
      end
      if (!memory.exists(
              job.hard_address + byte_index
          ) || memory[job.hard_address+byte_index] != value) begin
        fail($sformatf("job %0d hard byte %0d wrong", id, byte_index));
        return;
      end
    end

    if (job.export_llr) begin
      for (int position = 0; position < job.k; position++) begin
        if (!memory.exists(
                job.llr_address + position
            ) || memory[job.llr_address+position] != job.llr[position]) begin
          fail($sformatf("job %0d LLR byte %0d wrong (K %0d)", id, position, job.k));
          return;
        end
      end
    end

    if (job.bytes_written != expected_size) begin
      fail($sformatf("job %0d wrote %0d bytes, expected %0d", id, job.bytes_written,
                     expected_size));
    end
  endtask

  task automatic forget_memory(int id);
    job_t job = jobs[id];
    for (int byte_index = 0; byte_index < job.k / 8; byte_index++) begin
      memory.delete(job.hard_address + byte_index);
    end
    if (job.export_llr) begin
      for (int position = 0; position < job.k; position++) begin
        memory.delete(job.llr_address + position);
      end
    end
  endtask

  // queue aborts, held for a while on one queue at a time

  task automatic abort_drive();
    if (perf) return;
    if (abort_timer > 0) begin
      abort_timer--;
      if (abort_timer == 0) qm_abort_mask <= 8'd0;
    end else if ($urandom_range(0, 3999) == 0) begin
      int queue = $urandom_range(0, 7);
      qm_abort_mask <= 8'd1 << queue;
      qm_abort_seen[queue] = 1;
      abort_timer = $urandom_range(10, 300);
    end
  endtask

  task automatic fail(string text);
    $display("FAIL tf_out cycle %0d: %s", cycle, text);
    errors++;
    if (errors > 20) $finish;
  endtask

  initial begin
    int limit;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs_per_engine)) jobs_per_engine = 60;
    if (!$value$plusargs("errors=%d", error_rate)) error_rate = 10;
    perf = $test$plusargs("perf");
    void'($urandom(seed));

    res_valid = '0;
    res_release_wait = '0;
    res_job = '0;
    res_status = '0;
    res_half_iterations = '0;
    res_cycles = '0;
    res_hard_data = '0;
    res_llr_data = '0;
    dma_wr_req_ready = 0;
    dma_wr_ready = 0;
    dma_wr_resp_valid = 0;
    dma_wr_resp_status = 0;
    end_ready = 0;
    qm_abort_mask = 0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      engine_next[engine] = 0;
      engine_current[engine] = -1;
      engine_held[engine] = 0;
      engine_gap[engine] = 0;
    end
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1;

    limit = jobs_per_engine * ENGINES * 12000;
    while (jobs_done < jobs_per_engine * ENGINES && cycle < limit) begin
      @(posedge clk);
      engine_step();
      dma_step();
      end_step();
      engine_drive();
      dma_drive();
      abort_drive();
      end_ready <= $urandom_range(0, 3) != 0;
      cycle++;
    end

    if (cycle >= limit) fail($sformatf("only %0d jobs ended (cycle watchdog)", jobs_done));

    $display("jobs %0d: OK %0d CRC_FAIL %0d WINDOW %0d BUS %0d ABORTED %0d other %0d", jobs_done,
             status_count[TF_STATUS_OK], status_count[TF_STATUS_CRC_FAIL],
             status_count[TF_STATUS_WINDOW], status_count[TF_STATUS_BUS],
             status_count[TF_STATUS_ABORTED],
             status_count[TF_STATUS_TABLE] + status_count[TF_STATUS_HARQ]);

    if (perf) $display("read time: at most %0d cycles beyond the reads", read_overshoot);
    if (errors == 0) $display("PASS tf_out seed %0d", seed);
    else $display("FAIL tf_out seed %0d: %0d errors", seed, errors);
    $finish;
  end

endmodule
