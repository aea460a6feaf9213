// tf_ilv against an integer model

module tf_ilv_tb;

  localparam UNITS = 8;
  localparam LANES = 2 * UNITS;
  localparam WATCHDOG_CYCLES = 1500000;
  localparam STALL_PERCENT = 6;
  localparam WRITE_PERCENT = 80;
  localparam MAX_K = 8960;
  localparam RESULT_PIPE = 4;

  // DUT ports
  logic         clk = 1'b0;
  logic         rst_n = 1'b1;
  logic         stall = 1'b0;
  logic         ilv_start = 1'b0;
  logic         ilv_decoder = 1'b0;
  logic         ilv_mode = 1'b0;
  logic [ 10:0] ilv_length = '0;
  logic [ 13:0] ilv_k = '0;
  logic [ 13:0] ilv_f1 = '0;
  logic [ 13:0] ilv_f2 = '0;
  logic         ilv_table_set = 1'b0;
  logic         ilv_read_copy = 1'b0;
  logic         ilv_check = 1'b0;
  logic         read_valid = 1'b0;
  logic         read_pair = 1'b0;
  logic         read_segment = 1'b0;
  logic [ 10:0] read_step = '0;
  wire  [143:0] ilv_read_la;
  wire  [127:0] ilv_read_ls;
  wire  [447:0] ilv_read_tag;
  logic [ 15:0] write_valid = '0;
  logic [447:0] write_tag = '0;
  logic [143:0] write_extrinsic = '0;
  logic [127:0] write_ls = '0;
  logic [ 15:0] write_hard = '0;
  logic [127:0] write_llr = '0;
  wire          ilv_stall_request;
  wire  [ 15:0] ilv_result_valid;
  wire  [175:0] ilv_result_address;
  wire  [ 15:0] ilv_result_hard;
  wire  [127:0] ilv_result_llr;
  wire          ilv_idle;
  wire          ilv_perm_known;
  wire          ilv_perm_error;
  logic         table_load_valid = 1'b0;
  logic [743:0] table_load_job = '0;
  logic [  1:0] table_load_held = '0;
  wire          ilv_table_ready;
  wire          ilv_table_error;
  wire  [  3:0] ilv_table_status;
  wire          ilv_table_load_set;
  logic         invalidate_valid = 1'b0;
  logic [  2:0] invalidate_queue = '0;
  logic [ 39:0] invalidate_address = '0;
  logic [ 13:0] invalidate_k = '0;
  logic         invalidate_all_of_queue = 1'b0;
  wire          table_rd_req_valid;
  logic         table_rd_req_ready = 1'b0;
  wire  [  2:0] table_rd_req_queue;
  wire          table_rd_req_region;
  wire  [ 39:0] table_rd_req_addr;
  wire  [ 11:0] table_rd_req_beats;
  logic         table_rd_valid = 1'b0;
  wire          table_rd_ready;
  logic [255:0] table_rd_data = '0;
  logic         table_rd_last = 1'b0;
  logic [  1:0] table_rd_status = '0;
  logic [  7:0] qm_abort_mask = '0;

  // power-on reset, asserted before the first edge
  initial rst_n = 1'b0;

  tf_ilv dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .stall                  (stall),
      .ilv_start              (ilv_start),
      .ilv_decoder            (ilv_decoder),
      .ilv_mode               (ilv_mode),
      .ilv_length             (ilv_length),
      .ilv_k                  (ilv_k),
      .ilv_f1                 (ilv_f1),
      .ilv_f2                 (ilv_f2),
      .ilv_table_set          (ilv_table_set),
      .ilv_read_copy          (ilv_read_copy),
      .ilv_check              (ilv_check),
      .read_valid             (read_valid),
      .read_pair              (read_pair),
      .read_segment           (read_segment),
      .read_step              (read_step),
      .ilv_read_la            (ilv_read_la),
      .ilv_read_ls            (ilv_read_ls),
      .ilv_read_tag           (ilv_read_tag),
      .write_valid            (write_valid),
      .write_tag              (write_tag),
      .write_extrinsic        (write_extrinsic),
      .write_ls               (write_ls),
      .write_hard             (write_hard),
      .write_llr              (write_llr),
      .ilv_stall_request      (ilv_stall_request),
      .ilv_result_valid       (ilv_result_valid),
      .ilv_result_address     (ilv_result_address),
      .ilv_result_hard        (ilv_result_hard),
      .ilv_result_llr         (ilv_result_llr),
      .ilv_idle               (ilv_idle),
      .ilv_perm_known         (ilv_perm_known),
      .ilv_perm_error         (ilv_perm_error),
      .table_load_valid       (table_load_valid),
      .table_load_job         (table_load_job),
      .table_load_held        (table_load_held),
      .ilv_table_ready        (ilv_table_ready),
      .ilv_table_error        (ilv_table_error),
      .ilv_table_status       (ilv_table_status),
      .ilv_table_load_set     (ilv_table_load_set),
      .invalidate_valid       (invalidate_valid),
      .invalidate_queue       (invalidate_queue),
      .invalidate_address     (invalidate_address),
      .invalidate_k           (invalidate_k),
      .invalidate_all_of_queue(invalidate_all_of_queue),
      .table_rd_req_valid     (table_rd_req_valid),
      .table_rd_req_ready     (table_rd_req_ready),
      .table_rd_req_queue     (table_rd_req_queue),
      .table_rd_req_region    (table_rd_req_region),
      .table_rd_req_addr      (table_rd_req_addr),
      .table_rd_req_beats     (table_rd_req_beats),
      .table_rd_valid         (table_rd_valid),
      .table_rd_ready         (table_rd_ready),
      .table_rd_data          (table_rd_data),
      .table_rd_last          (table_rd_last),
      .table_rd_status        (table_rd_status),
      .qm_abort_mask          (qm_abort_mask)
  );

  always #5 clk = ~clk;

  // model state
  int errors = 0;
  int checks = 0;
  int cycle = 0;
  int K;
  int M;
  int pi          [MAX_K];
  int pinv        [MAX_K];
  bit pi_ok;
  int memory_la   [    2] [MAX_K];
  int memory_ls   [    2] [MAX_K];
  bit memory_set  [    2] [MAX_K];
  int result_count[MAX_K];
  int result_hard [MAX_K];
  int result_llr  [MAX_K];

  // The schedule of the MAP units: a request is a pair (step, step + 1) or a
  // single step, or an idle phase (step -1). A write unit is the same for the
  // results.
  typedef struct {
    int step;
    bit pair;
    bit segment;
    int slot;
  } request_t;

  request_t read_order[$];
  request_t write_order[$];
  int slot_reads[$];
  int slot_write_end[$];
  int window_steps;
  int first_windows;
  int first_last_length;

  // half-iteration in progress
  bit half_running = 1'b0;
  bit half_decoder;
  bit half_mode;
  bit half_copy;
  int read_index;
  int pipe_request[3] = '{-1, -1, -1};
  int check_request = -1;
  int writes_released;
  int write_index;
  int writes_taken;
  request_t write_current;
  int stall_count;
  int request_cycles;

  // run conditions: random stalls and gaps, or a MAP at full speed
  bit tight = 1'b0;
  // what the stall request must do in the running half-iteration
  localparam REQUEST_ANY = 0;
  localparam REQUEST_NONE = 1;
  localparam REQUEST_PACED = 2;
  int request_rule = REQUEST_ANY;
  bit request_watch = 1'b0;
  bit request_watch_paced = 1'b0;
  int request_faults;
  int paced_cycles;
  int first_write_cycle;
  int first_read_cycle;
  int reads_taken;
  int last_half_start;
  int last_half_cycles;
  int last_write_cycles;

  function automatic string speed();
    string text = "";
    if (tight) text = " at full speed";
    return text;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("FAIL %s (cycle %0d)", message, cycle);
  endtask

  function automatic int position(input int value);
    return ((value / M) << 11) | (value % M);
  endfunction

  // expected read of unit j at step t: {source, natural tag, target tag}
  function automatic void expected(input int unit, input int step, output int source,
                                   output int natural, output int target);
    int index = unit * M + step;
    if (!half_decoder) begin
      source  = index;
      natural = index;
      target  = (half_mode == 1'b0) ? index : pinv[index];
    end else begin
      source  = (half_mode == 1'b0) ? pi[index] : index;
      natural = pi[index];
      target  = pi[index];
    end
  endfunction

  // Cycle watchdog, +max_cycles=N for a test of a few cases
  int watchdog_cycles = WATCHDOG_CYCLES;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // the stall request against the rule of the half-iteration
  always @(posedge clk) begin
    if (rst_n && request_watch) begin
      if (request_rule == REQUEST_NONE && ilv_stall_request) begin
        request_faults++;
        if (request_faults == 1) fail($sformatf("stall request in a full-rate half-iteration"));
      end
    end
    if (rst_n && request_watch_paced) begin
      paced_cycles++;
      if (!stall && !ilv_stall_request) begin
        request_faults++;
        if (request_faults == 1) fail("unstalled cycle without a stall request when paced");
      end
    end
  end

  // MAP side: reads, writes and the stall, all judged at the clock edge
  always @(posedge clk) begin
    bit unstalled;
    unstalled = !stall;

    if (half_running && unstalled) begin
      pipe_request[2] = pipe_request[1];
      pipe_request[1] = pipe_request[0];
      pipe_request[0] = (read_valid) ? read_index - 1 : -1;
      check_request   = pipe_request[2];
      if (read_valid && request_rule == REQUEST_PACED) request_watch_paced = 1'b1;
      if (read_valid) begin
        if (reads_taken == 0) first_read_cycle = cycle;
        reads_taken++;
      end
      if (write_valid != 0) begin
        if (writes_taken == 0) first_write_cycle = cycle;
        writes_taken++;
        for (int lane = 0; lane < 2; lane++) begin
          if (lane == 0 || write_current.pair) begin
            for (int unit = 0; unit < UNITS; unit++) begin
              int source, natural, target, index;
              index = 2 * unit + lane;
              expected(unit, write_current.step + lane, source, natural, target);
              memory_la[!half_copy][target] = int'(write_extrinsic[index*9+:9]);
              memory_ls[!half_copy][target] = int'(write_ls[index*8+:8]);
              memory_set[!half_copy][target] = 1'b1;
              result_hard[natural] = int'(write_hard[index]);
              result_llr[natural] = int'(write_llr[index*8+:8]);
            end
          end
        end
      end
    end else begin
      check_request = -1;
    end

    if (half_running && writes_taken == write_order.size()) begin
      half_running = 1'b0;
      request_watch_paced = 1'b0;
      read_valid  <= 1'b0;
      write_valid <= '0;
    end

    // stall follows the request by one cycle, plus random stalls
    stall <= ilv_stall_request || (!tight && $urandom_range(99) < STALL_PERCENT);
    if (ilv_stall_request) stall_count++;

    // next read, held while stalled; an idle phase of the schedule sends nothing
    if (half_running && (unstalled || !read_valid)) begin
      if (read_index < read_order.size() && (tight || $urandom_range(9) != 0)) begin
        request_t request;
        request = read_order[read_index];
        read_index++;
        read_valid   <= request.step >= 0;
        read_pair    <= request.pair;
        read_segment <= request.segment;
        read_step    <= (request.step >= 0) ? 11'(request.step) : 11'($urandom);
      end else begin
        read_valid <= 1'b0;
        read_pair  <= 1'($urandom);
        read_step  <= 11'($urandom);
      end
    end

    // next write: a unit whose slot has all its reads back, held while stalled
    if (half_running && (unstalled || write_valid == 0)) begin
      if (write_index < writes_released && (tight || $urandom_range(99) < WRITE_PERCENT)) begin
        logic [15:0] lanes;
        write_current = write_order[write_index];
        write_index++;
        lanes = '0;
        for (int lane = 0; lane < LANES; lane++) begin
          int unit, step, source, natural, target;
          bit used;
          unit = lane / 2;
          step = write_current.step + lane % 2;
          used = (lane % 2 == 0) || write_current.pair;
          lanes[lane] = used;
          if (used) begin
            expected(unit, step, source, natural, target);
            write_tag[lane*28+:28] <= {14'(position(natural)), 14'(position(target))};
          end else begin
            write_tag[lane*28+:28] <= 28'($urandom);
          end
          write_extrinsic[lane*9+:9] <= 9'($urandom);
          write_ls[lane*8+:8]        <= 8'($urandom);
          write_hard[lane]           <= 1'($urandom);
          write_llr[lane*8+:8]       <= 8'($urandom);
        end
        write_valid <= lanes;
      end else begin
        write_valid <= '0;
      end
    end
  end

  // read data, visible after three unstalled edges
  always @(negedge clk) begin
    if (check_request >= 0) begin
      request_t request;
      request = read_order[check_request];
      for (int lane = 0; lane < LANES; lane++) begin
        int unit, step, source, natural, target;
        logic [27:0] tag;
        unit = lane / 2;
        step = request.step + lane % 2;
        if (lane % 2 == 1 && !request.pair) continue;
        expected(unit, step, source, natural, target);
        tag = ilv_read_tag[lane*28+:28];
        checks++;
        if (tag !== {14'(position(natural)), 14'(position(target))}) begin
          fail($sformatf(
               "unit %0d lane %0d step %0d tag %h, expected natural %0d target %0d",
               unit,
               lane % 2,
               step,
               tag,
               natural,
               target
               ));
        end
        if (memory_set[half_copy][source]) begin
          if (int'(ilv_read_la[lane*9+:9]) != memory_la[half_copy][source] ||
              int'(ilv_read_ls[lane*8+:8]) != memory_ls[half_copy][source]) begin
            fail($sformatf(
                 "unit %0d lane %0d step %0d read %0d/%0d at %0d, expected %0d/%0d",
                 unit,
                 lane % 2,
                 step,
                 ilv_read_la[lane*9+:9],
                 ilv_read_ls[lane*8+:8],
                 source,
                 memory_la[half_copy][source],
                 memory_ls[half_copy][source]
                 ));
          end
        end
      end
      slot_reads[request.slot]--;
      if (slot_reads[request.slot] == 0) writes_released = slot_write_end[request.slot];
    end

    // natural-order results, half-bank 2b + h
    for (int index = 0; index < LANES; index++) begin
      if (ilv_result_valid[index]) begin
        int bank, address, natural;
        bank = index / 2;
        address = int'(ilv_result_address[index*11+:11]);
        natural = bank * M + address;
        if (address >= M || address % 2 != index % 2) begin
          fail($sformatf("result of half-bank %0d at address %0d", index, address));
        end else begin
          result_count[natural]++;
          if (int'(ilv_result_hard[index]) != result_hard[natural] ||
              int'(ilv_result_llr[index*8+:8]) != result_llr[natural]) begin
            fail($sformatf(
                 "result at %0d is %0d/%0d, expected %0d/%0d",
                 natural,
                 ilv_result_hard[index],
                 ilv_result_llr[index*8+:8],
                 result_hard[natural],
                 result_llr[natural]
                 ));
          end
        end
      end
    end
  end

  // DMA model of the table client. Requests are answered in order. Each must
  // be one burst that continues the table where the last one ended, and the
  // beats requested and not yet taken must fit the client's read buffer of
  // 32 beats.
  localparam TABLE_CREDIT = 32;
  int table_memory[];
  bit table_region_error = 1'b0;
  int dma_requests = 0;
  int dma_requests_aborted = 0;
  int dma_open_beats = 0;
  int dma_next_beat = 0;
  int dma_pending[$];
  bit dma_present;
  longint table_base;

  always @(posedge clk) begin
    if (table_rd_req_valid && table_rd_req_ready) begin
      int first;
      int beats;
      dma_requests++;
      if (qm_abort_mask[table_rd_req_queue]) dma_requests_aborted++;
      beats = int'(table_rd_req_beats);
      first = int'((longint'(table_rd_req_addr) - table_base) / 32);
      if (first != dma_next_beat)
        fail($sformatf("table read at %h, expected beat %0d", table_rd_req_addr, dma_next_beat));
      if (beats < 1 || beats > 16 || (int'(table_rd_req_addr[8:5]) + beats > 16))
        fail($sformatf("table read of %0d beats at %h is not one burst", beats, table_rd_req_addr));
      if (first + beats > (K + 15) / 16) fail("table read past the table");

      dma_next_beat = first + beats;
      dma_open_beats += beats;
      if (dma_open_beats > TABLE_CREDIT)
        fail($sformatf("%0d table beats requested and not taken", dma_open_beats));
      // a refused request answers one beat
      for (int beat = 0; beat < (table_region_error ? 1 : beats); beat++) begin
        bit last;
        last = table_region_error || beat == beats - 1;
        dma_pending.push_back(((first + beat) << 1) | int'(last));
      end
      if (table_region_error) dma_open_beats -= beats - 1;
    end

    if (table_rd_valid && table_rd_ready) dma_open_beats--;

    table_rd_req_ready <= ($urandom_range(3) == 0);
    dma_present = $urandom_range(3) != 0;
    if (dma_pending.size() != 0 && (!table_rd_valid || table_rd_ready) && dma_present) begin
      logic [255:0] beat;
      int entry_beat;
      entry_beat = dma_pending[0] >> 1;
      for (int entry = 0; entry < 16; entry++) begin
        int index;
        index = entry_beat * 16 + entry;
        beat[entry*16+:16] = (index < table_memory.size()) ? 16'(table_memory[index]) : 16'($urandom);
      end
      table_rd_valid  <= 1'b1;
      table_rd_data   <= beat;
      table_rd_status <= table_region_error ? 2'd1 : 2'd0;
      table_rd_last   <= dma_pending[0][0];
      void'(dma_pending.pop_front());
    end else if (table_rd_ready) begin
      table_rd_valid <= 1'b0;
    end
  end

  // Schedule of a half-iteration. Two segments of ceil(M / 2) and floor(M / 2)
  // steps with windows of 32 above M = 128, else one segment with windows of
  // 64 (M below 64: one window). In slot k window k of each segment is read
  // backwards in pairs from its end, with a single first step when its length
  // is odd, and the segments alternate cycle by cycle. A short sub-block
  // idles in every other cycle. The writes of a window go forwards in pairs
  // from its start, with a single last step when its length is odd.
  function automatic void make_schedule();
    int segments = (M > 128) ? 2 : 1;
    int segment_start[2];
    int segment_length[2];
    read_order.delete();
    write_order.delete();
    slot_reads.delete();
    slot_write_end.delete();
    segment_start[0] = 0;
    segment_length[0] = (segments == 2) ? (M + 1) / 2 : M;
    segment_start[1] = segment_length[0];
    segment_length[1] = M - segment_length[0];
    window_steps = (segments == 2) ? 32 : ((M < 64) ? M : 64);
    first_windows = (segment_length[0] + window_steps - 1) / window_steps;
    first_last_length = segment_length[0] - (first_windows - 1) * window_steps;

    for (int slot = 0; slot < first_windows; slot++) begin
      request_t beta[2][$];
      request_t alpha[2][$];
      int reads = 0;
      for (int segment = 0; segment < segments; segment++) begin
        int start = segment_start[segment] + slot * window_steps;
        int finish = start + window_steps;
        request_t request;
        if (slot * window_steps >= segment_length[segment]) continue;
        if (finish > segment_start[segment] + segment_length[segment])
          finish = segment_start[segment] + segment_length[segment];
        request.segment = segment[0];
        request.slot = slot;
        for (int step = finish - 2; step >= start; step -= 2) begin
          request.step = step;
          request.pair = 1'b1;
          beta[segment].push_back(request);
        end
        if ((finish - start) % 2 == 1) begin
          request.step = start;
          request.pair = 1'b0;
          beta[segment].push_back(request);
        end
        for (int step = start; step + 1 < finish; step += 2) begin
          request.step = step;
          request.pair = 1'b1;
          alpha[segment].push_back(request);
        end
        if ((finish - start) % 2 == 1) begin
          request.step = finish - 1;
          request.pair = 1'b0;
          alpha[segment].push_back(request);
        end
      end

      for (int phase = 0; phase < 2 * beta[0].size(); phase++) begin
        int segment = phase % 2;
        int index = phase / 2;
        request_t request;
        if (segment < segments && index < beta[segment].size()) begin
          read_order.push_back(beta[segment][index]);
          reads++;
        end else if (segments == 1) begin
          request.step = -1;
          request.pair = 1'b0;
          request.segment = 1'b1;
          request.slot = slot;
          read_order.push_back(request);
        end
      end
      for (int index = 0; index < alpha[0].size(); index++) begin
        write_order.push_back(alpha[0][index]);
        if (segments == 2 && index < alpha[1].size()) write_order.push_back(alpha[1][index]);
      end
      slot_reads.push_back(reads);
      slot_write_end.push_back(write_order.size());
    end
  endfunction

  // cycles from map_start to map_done without the pipeline: W n0 + 2 ceil(L0 / 2)
  function automatic int shortest_half();
    return window_steps * first_windows + 2 * ((first_last_length + 1) / 2);
  endfunction

  task automatic run_half(input bit decoder, input bit mode, input bit copy, input bit table_set,
                          input bit check, input int f1, input int f2, input int rule);
    int idle_wait;
    int started;
    int half_cycles;
    @(posedge clk);
    started         = cycle;
    last_half_start = cycle;
    ilv_start     <= 1'b1;
    ilv_decoder   <= decoder;
    ilv_mode      <= mode;
    ilv_length    <= 11'(M);
    ilv_k         <= 14'(K);
    ilv_f1        <= 14'(f1);
    ilv_f2        <= 14'(f2);
    ilv_table_set <= table_set;
    ilv_read_copy <= copy;
    ilv_check     <= check;
    @(posedge clk);
    ilv_start <= 1'b0;

    for (int index = 0; index < K; index++) begin
      result_count[index] = 0;
      memory_set[!copy][index] = 1'b0;
    end

    half_decoder = decoder;
    half_mode = mode;
    half_copy = copy;
    make_schedule();
    read_index = 0;
    writes_released = 0;
    write_index = 0;
    writes_taken = 0;
    reads_taken = 0;
    pipe_request = '{-1, -1, -1};
    request_rule = rule;
    request_faults = 0;
    paced_cycles = 0;
    request_watch = 1'b1;
    half_running = 1'b1;
    while (half_running) @(posedge clk);

    idle_wait = 0;
    while (!ilv_idle) begin
      @(posedge clk);
      idle_wait++;
    end
    half_cycles = cycle - started;
    last_half_cycles = half_cycles;
    last_write_cycles = cycle - first_write_cycle;

    repeat (2) @(posedge clk);
    request_watch = 1'b0;
    for (int index = 0; index < K; index++) begin
      if (result_count[index] != 1) begin
        fail($sformatf("natural position %0d got %0d results", index, result_count[index]));
        break;
      end
      if (!memory_set[!copy][index]) begin
        fail($sformatf("extrinsic at %0d never written", index));
        break;
      end
    end
    if (rule == REQUEST_PACED && paced_cycles == 0) fail("paced half-iteration never watched");
    if (request_faults != 0) begin
      $display("FAIL K %0d decoder %0b mode %0b: %0d cycles break the stall request rule %0d", K,
               decoder, mode, request_faults, rule);
    end

    // a MAP unit is never done before W n0 + 2 ceil(L0 / 2) cycles
    while (cycle - started < shortest_half()) @(posedge clk);
  endtask

  task automatic forget_memory();
    for (int index = 0; index < MAX_K; index++) begin
      memory_set[0][index] = 1'b0;
      memory_set[1][index] = 1'b0;
    end
  endtask

  // QPP half-iterations, natural, interleaved with the check, natural again.
  // Interleaved ones with M odd are paced, all others run without a stall
  // request.
  function automatic void qpp_model(input int k, input int f1, input int f2);
    bit seen[MAX_K];
    K = k;
    M = k / 8;
    pi_ok = 1'b1;
    for (int index = 0; index < K; index++) seen[index] = 1'b0;
    for (int index = 0; index < K; index++) begin
      longint value = (longint'(f1) * index + longint'(f2) * index * index) % longint'(K);
      pi[index] = int'(value);
      if (seen[pi[index]]) pi_ok = 1'b0;
      seen[pi[index]] = 1'b1;
    end
    for (int index = 0; index < K; index++) pinv[pi[index]] = index;
  endfunction

  task automatic qpp_case(input int k, input int f1, input int f2);
    int natural_cycles;
    int interleaved_cycles;
    forget_memory();
    qpp_model(k, f1, f2);

    if (!pi_ok) $display("FAIL qpp_case called with a pair that does not permute");
    run_half(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, f1, f2, REQUEST_NONE);
    natural_cycles = last_half_cycles;
    run_half(1'b1, 1'b0, 1'b1, 1'b0, 1'b1, f1, f2, (M % 2 == 1) ? REQUEST_PACED : REQUEST_NONE);
    interleaved_cycles = last_half_cycles;
    if (ilv_perm_error) fail($sformatf("K %0d f1 %0d f2 %0d flagged as no permutation", k, f1, f2));
    run_half(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, f1, f2, REQUEST_NONE);
    $display(
        "qpp K %0d f1 %0d f2 %0d%s: %0d and %0d cycles (natural, interleaved), %0d stall requests",
        k, f1, f2, speed(), natural_cycles, interleaved_cycles, stall_count);
  endtask

  // Table-wait stall. A natural half-iteration of the old pair fills the read
  // copy. The natural half-iteration of the new pair then starts and ends
  // after no read at all, which no MAP unit could do, so the interleaved one
  // starts delay cycles later while the QPP table is still being built. With
  // delay 0 there is no natural start and the interleaved half-iteration
  // brings the new pair itself. The table is ready ceil(M / 2) + 8 cycles
  // after the request, which sets the expected wait.
  int table_waits = 0;

  task automatic table_wait_case(input int k, input int old_f1, input int old_f2, input int f1,
                                 input int f2, input int delay);
    int natural_start;
    int ready;
    int expected_waits;
    int waits;
    int first_read;
    forget_memory();
    qpp_model(k, old_f1, old_f2);
    run_half(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, old_f1, old_f2, REQUEST_NONE);

    qpp_model(k, f1, f2);
    if (!pi_ok) $display("FAIL table_wait_case called with a pair that does not permute");
    waits = dut.u_tf_ilv_chk.table_wait_cycles;
    @(posedge clk);
    natural_start = cycle;
    ilv_start     <= (delay != 0);
    ilv_decoder   <= 1'b0;
    ilv_mode      <= 1'b0;
    ilv_length    <= 11'(M);
    ilv_k         <= 14'(K);
    ilv_f1        <= 14'(f1);
    ilv_f2        <= 14'(f2);
    ilv_table_set <= 1'b0;
    ilv_read_copy <= 1'b0;
    ilv_check     <= 1'b0;
    if (delay == 0) natural_start = cycle + 1;
    ready = (M + 1) / 2 + 8;
    expected_waits = (delay < ready) ? ready - delay : 0;
    repeat (delay - 1) begin
      @(posedge clk);
      ilv_start <= 1'b0;
    end

    run_half(1'b1, 1'b0, 1'b1, 1'b0, 1'b1, f1, f2, (M % 2 == 1) ? REQUEST_PACED : REQUEST_ANY);
    waits = dut.u_tf_ilv_chk.table_wait_cycles - waits;
    first_read = first_read_cycle - natural_start;
    table_waits += waits;
    if (last_half_start - natural_start != delay)
      fail($sformatf(
           "interleaved start %0d cycles after the natural one, expected %0d",
           last_half_start - natural_start,
           delay
           ));
    if (ilv_perm_error) fail($sformatf("K %0d f1 %0d f2 %0d flagged as no permutation", k, f1, f2));
    if (waits != expected_waits)
      fail($sformatf(
           "K %0d start after %0d cycles: %0d table-wait cycles, expected %0d",
           k,
           delay,
           waits,
           expected_waits
           ));

    // at full speed the first read goes in the cycle after the stall ends
    if (tight && first_read > ((delay > ready) ? delay : ready) + 2)
      fail($sformatf(
           "K %0d start after %0d cycles: first read after %0d cycles", k, delay, first_read));
    $display(
        "table wait K %0d f1 %0d f2 %0d%s, start after %0d cycles: %0d wait cycles, first read after %0d",
        k, f1, f2, speed(), delay, waits, first_read);
  endtask

  // QPP pair checked by the natural half-iteration that builds the tables,
  // not before they are complete, and again by the interleaved one, no reads
  // needed
  task automatic check_verdict(input string half, input int waited, input int most);
    checks++;
    if (!ilv_perm_known)
      fail($sformatf("K %0d %s: no verdict %0d cycles after the start", K, half, most));
    else if (ilv_perm_error == pi_ok)
      fail($sformatf("K %0d %s: permutes %0b but error %0b", K, half, pi_ok, ilv_perm_error));
    $display("qpp check K %0d f1 %0d f2 %0d %s: verdict after %0d cycles, permutes %0b, error %0b",
             K, ilv_f1, ilv_f2, half, waited, pi_ok, ilv_perm_error);
  endtask

  task automatic qpp_check_case(input int k, input int f1, input int f2);
    bit seen[MAX_K];
    int waited;
    K = k;
    M = k / 8;
    pi_ok = 1'b1;
    for (int index = 0; index < K; index++) seen[index] = 1'b0;
    for (int index = 0; index < K; index++) begin
      int value = int'((longint'(f1) * index + longint'(f2) * index * index) % longint'(K));
      if (seen[value]) pi_ok = 1'b0;
      seen[value] = 1'b1;
    end
    @(posedge clk);
    ilv_start <= 1'b1;
    ilv_decoder <= 1'b0;
    ilv_mode <= 1'b0;
    ilv_length <= 11'(M);
    ilv_k <= 14'(K);
    ilv_f1 <= 14'(f1);
    ilv_f2 <= 14'(f2);
    ilv_check <= 1'b1;
    @(posedge clk);
    ilv_start <= 1'b0;
    @(posedge clk);
    if (ilv_perm_known) fail($sformatf("K %0d natural: verdict kept over the start", K));

    waited = 0;
    while (!ilv_perm_known && waited < M + 20) begin
      @(posedge clk);
      waited++;
    end
    check_verdict("natural", waited, M + 20);
    if (waited < (M + 1) / 2)
      fail($sformatf("K %0d natural: verdict after %0d cycles, before the table", K, waited));

    repeat (4) @(posedge clk);
    ilv_start   <= 1'b1;
    ilv_decoder <= 1'b1;
    @(posedge clk);
    ilv_start <= 1'b0;
    @(posedge clk);
    if (ilv_perm_known) fail($sformatf("K %0d interleaved: verdict kept over the start", K));

    waited = 0;
    while (!ilv_perm_known && waited < 50) begin
      @(posedge clk);
      waited++;
    end
    check_verdict("interleaved", waited, 50);
    ilv_check <= 1'b0;
  endtask

  // table loads
  function automatic logic [743:0] job_word(input int queue, input int k, input bit reuse,
                                            input longint address);
    logic [743:0] word = '0;
    word[4+:3] = 3'(queue);
    word[7+4] = reuse;
    word[7+32*1+:14] = 14'(k);
    word[7+32*12+:32] = 32'(address);
    word[7+32*13+:8] = 8'(address >> 32);
    return word;
  endfunction

  task automatic load_table(input int queue, input bit reuse, input longint address,
                            input bit [1:0] held, input bit expect_error, input int expect_status,
                            input bit expect_dma, output bit loaded_set);
    int waited = 0;
    int requests_before = dma_requests;

    table_base = address;
    dma_next_beat = 0;
    @(posedge clk);
    table_load_valid <= 1'b1;
    table_load_job   <= job_word(queue, K, reuse, address);
    table_load_held  <= held;
    @(posedge clk);
    table_load_valid <= 1'b0;
    while (!ilv_table_ready && waited < 4 * K + 2000) begin
      @(posedge clk);
      waited++;
    end
    if (!ilv_table_ready) begin
      fail("table load never finished");
      return;
    end

    loaded_set = ilv_table_load_set;
    if (dma_pending.size() != 0 || table_rd_valid || dma_open_beats != 0)
      fail("table load finished with beats still to come");
    if (ilv_table_error != expect_error || (expect_error && int'(ilv_table_status) != expect_status))
      fail($sformatf(
           "table load error %0b status %0d, expected %0b status %0d",
           ilv_table_error,
           ilv_table_status,
           expect_error,
           expect_status
           ));
    if (held[loaded_set] && !reuse) fail("table loaded into a held set");
    if ((dma_requests != requests_before) != expect_dma)
      fail($sformatf("table load made %0d DMA requests", dma_requests - requests_before));

    $display("table K %0d queue %0d: set %0d error %0b status %0d after %0d cycles", K, queue,
             loaded_set, ilv_table_error, ilv_table_status, waited);
    @(posedge clk);
  endtask

  // no request shows up once the load's queue is aborted
  bit request_shown_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n && table_rd_req_valid && !request_shown_q && qm_abort_mask[table_rd_req_queue])
      fail($sformatf("table read at %h requested after its abort", table_rd_req_addr));
    request_shown_q <= table_rd_req_valid && !table_rd_req_ready;
  end

  // A K = 8,960 load of queue 5 aborted after some cycles ends ABORTED once its
  // open requests are drained, and leaves no valid set behind.
  task automatic abort_case(input int delay, input bit expect_dma);
    bit set;
    K = 8960;
    M = 1120;
    table_memory = new[K];
    for (int index = 0; index < K; index++) table_memory[index] = (index * 37) % K;
    fork
      load_table(5, 1'b0, 64'h30_0000 + longint'(delay) * 64, 2'b00, 1'b1, 7, expect_dma, set);
      begin
        repeat (delay) @(posedge clk);
        qm_abort_mask[5] <= 1'b1;
      end
    join
    qm_abort_mask[5] <= 1'b0;
    load_table(5, 1'b1, 64'h30_0000 + longint'(delay) * 64, 2'b00, 1'b0, 0, 1'b1, set);
  endtask

  // Crowded tables: the sixteen entries of every write cycle land on one
  // half-bank, sixteen consecutive addresses of its parity, and the
  // half-banks take turns in runs. Kind 1 crowds the even half-iterations
  // (targets pi(x)), kind 2 the odd ones (targets pi^-1(x)). The schedule of
  // M must have only pairs, and M / 2 must be a multiple of 16.
  function automatic bit crowd_table(input int kind);
    int half_bank = 0;
    int used = 0;
    int map[MAX_K];
    make_schedule();
    if (M % 32 != 0) return 1'b0;
    foreach (write_order[index]) begin
      if (!write_order[index].pair) return 1'b0;
      if (used == M / 2) begin
        half_bank++;
        used = 0;
      end
      for (int unit = 0; unit < UNITS; unit++) begin
        for (int lane = 0; lane < 2; lane++) begin
          int address = (half_bank % 2) + 2 * (used + 2 * unit + lane);
          map[unit*M+write_order[index].step+lane] = (half_bank / 2) * M + address;
        end
      end
      used += 16;
    end
    for (int index = 0; index < K; index++) begin
      if (kind == 1) pi[index] = map[index];
      else pi[map[index]] = index;
    end
    return half_bank == 15 && used == M / 2;
  endfunction

  task automatic table_case(input int k, input int kind, input bit [1:0] held, output bit set);
    forget_memory();
    K = k;
    M = k / 8;
    for (int index = 0; index < K; index++) pi[index] = index;
    if (kind == 0) begin
      for (int index = K - 1; index > 0; index--) begin
        int other = $urandom_range(index);
        int value = pi[index];
        pi[index] = pi[other];
        pi[other] = value;
      end
    end else if (!crowd_table(kind)) begin
      fail($sformatf("no crowded table of kind %0d at K %0d", kind, k));
    end
    for (int index = 0; index < K; index++) pinv[pi[index]] = index;
    table_memory = new[K];
    for (int index = 0; index < K; index++) table_memory[index] = pi[index];

    load_table(2, 1'b0, 64'h12_3456_7800 + longint'(k) * 64, held, 1'b0, 0, 1'b1, set);
    run_half(1'b0, 1'b1, 1'b0, set, 1'b0, 0, 0, REQUEST_ANY);
    check_crowd_rate(kind == 2);
    run_half(1'b1, 1'b1, 1'b1, set, 1'b0, 0, 0, REQUEST_ANY);
    check_crowd_rate(kind == 1);
    run_half(1'b0, 1'b1, 1'b0, set, 1'b0, 0, 0, REQUEST_ANY);
    check_crowd_rate(kind == 2);
    $display("table K %0d kind %0d%s: %0d stall requests", k, kind, speed(), stall_count);
  endtask

  // A crowded half-iteration at full speed is held to the one write per
  // cycle of a FIFO: its writes end within K cycles of the first, plus the
  // pipeline and one window of reads.
  task automatic check_crowd_rate(input bit crowded);
    if (crowded && tight) begin
      $display("crowded half-iteration K %0d: %0d cycles from the first write to idle", K,
               last_write_cycles);
      if (last_write_cycles > K + 64)
        fail($sformatf(
             "crowded half-iteration took %0d cycles to write %0d entries", last_write_cycles, K));
    end
  endtask

  // Groups of cases, all of them unless +cases=GROUP,GROUP,... names some
  localparam string GROUPS[8] = '{
      "qpp_small",
      "qpp",
      "check",
      "pair_change",
      "table",
      "abort",
      "table_wait",
      "table_wait_first"
  };
  string chosen_cases = "";
  string chosen[$];

  // the table-wait groups only when named, because the others forbid the stall
  function automatic bit run_group(input string group);
    if (chosen.size() == 0) return group != "table_wait" && group != "table_wait_first";
    foreach (chosen[index]) if (chosen[index] == group) return 1'b1;
    return 1'b0;
  endfunction

  task automatic choose_groups();
    int first = 0;
    if (!$value$plusargs("cases=%s", chosen_cases)) return;
    for (int index = 0; index <= chosen_cases.len(); index++) begin
      if (index == chosen_cases.len() || chosen_cases[index] == ",") begin
        string group = chosen_cases.substr(first, index - 1);
        bit known = 1'b0;
        foreach (GROUPS[known_index]) if (GROUPS[known_index] == group) known = 1'b1;
        if (!known) fail($sformatf("+cases names no group '%s'", group));
        chosen.push_back(group);
        first = index + 1;
      end
    end
  endtask

  initial begin
    bit set;
    bit other_set;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("max_cycles=%d", watchdog_cycles));
    choose_groups();
    void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    // QPP pairs of the LTE table, odd M paced (K = 40, 104, 1,032 and 8,920)
    stall_count = 0;
    if (run_group("qpp_small")) begin
      qpp_case(40, 3, 10);
      qpp_case(48, 7, 12);
      qpp_case(104, 7, 26);
    end
    if (run_group("qpp")) begin
      qpp_case(1008, 55, 84);
      qpp_case(1032, 905, 774);
      qpp_case(6144, 263, 480);
      qpp_case(8960, 3, 140);
      qpp_case(8920, 3, 2230);
      qpp_case(8920, 1003, 6690);
    end
    if (run_group("check")) begin
      qpp_check_case(6144, 3, 480);
      qpp_check_case(40, 5, 10);
      qpp_check_case(1024, 31, 62);
      qpp_check_case(6144, 263, 480);
    end
    if (run_group("qpp")) qpp_case(1024, 31, 64);

    // pair changes at full speed, so the interleaved half-iteration starts as
    // early as a MAP unit allows and must find the QPP table built
    if (run_group("pair_change")) begin
      tight = 1'b1;
      qpp_case(6144, 301, 96);
      qpp_case(6144, 263, 480);
      qpp_case(8960, 3, 70);
      qpp_case(8920, 1003, 6690);
      qpp_case(1032, 905, 774);
      qpp_case(1024, 31, 64);
      tight = 1'b0;
    end

    if (run_group("table")) begin
      // random tables, and tables that crowd one half-bank in every cycle
      stall_count = 0;
      table_case(1024, 0, 2'b00, set);
      stall_count = 0;
      table_case(40, 0, {set, !set}, other_set);
      if (other_set == set) fail("load ignored the held set");
      table_case(104, 0, 2'b00, set);
      table_case(1000, 0, 2'b00, set);
      table_case(8960, 0, 2'b00, set);
      stall_count = 0;
      table_case(4096, 1, 2'b00, set);
      if (stall_count == 0) fail("crowded table never asked for a stall");
      table_case(1024, 2, 2'b00, set);
      tight = 1'b1;
      table_case(4096, 1, 2'b00, set);
      table_case(4096, 2, 2'b00, set);
      table_case(1024, 1, 2'b00, set);
      tight = 1'b0;
      table_case(512, 0, 2'b00, set);

      // reuse, invalidation and the queue reset
      load_table(2, 1'b1, 64'h12_3456_7800 + 512 * 64, 2'b00, 1'b0, 0, 1'b0, other_set);
      if (other_set != set) fail("reuse picked the wrong set");
      load_table(3, 1'b1, 64'h12_3456_7800 + 512 * 64, 2'b00, 1'b0, 0, 1'b1, other_set);
      load_table(3, 1'b1, 64'h12_3456_7800 + 512 * 64, 2'b00, 1'b0, 0, 1'b0, other_set);
      @(posedge clk);
      invalidate_valid <= 1'b1;
      invalidate_queue <= 3'd3;
      invalidate_all_of_queue <= 1'b1;
      @(posedge clk);
      invalidate_valid <= 1'b0;
      invalidate_all_of_queue <= 1'b0;
      load_table(3, 1'b1, 64'h12_3456_7800 + 512 * 64, 2'b00, 1'b0, 0, 1'b1, other_set);
      @(posedge clk);
      invalidate_valid   <= 1'b1;
      invalidate_queue   <= 3'd3;
      invalidate_address <= 40'(64'h12_3456_7800 + 512 * 64);
      invalidate_k       <= 14'(512);
      @(posedge clk);
      invalidate_valid <= 1'b0;
      load_table(3, 1'b1, 64'h12_3456_7800 + 512 * 64, 2'b00, 1'b0, 0, 1'b1, other_set);

      // table errors, an entry of K or more, a repeat and a refused read
      K = 256;
      M = 32;
      table_memory = new[K];
      for (int index = 0; index < K; index++) table_memory[index] = (index * 37) % K;
      table_memory[100] = K;
      load_table(4, 1'b0, 64'h20_0000, 2'b00, 1'b1, 3, 1'b1, set);
      for (int index = 0; index < K; index++) table_memory[index] = (index * 37) % K;
      table_memory[200] = table_memory[13];
      load_table(4, 1'b0, 64'h20_0000, 2'b00, 1'b1, 3, 1'b1, set);
      load_table(4, 1'b1, 64'h20_0000, 2'b00, 1'b1, 3, 1'b1, set);
      table_region_error = 1'b1;
      for (int index = 0; index < K; index++) table_memory[index] = (index * 37) % K;
      load_table(4, 1'b0, 64'h20_0000, 2'b00, 1'b1, 4, 1'b1, set);
      table_region_error = 1'b0;
      load_table(4, 1'b0, 64'h20_0000, 2'b00, 1'b0, 0, 1'b1, set);
    end

    if (run_group("abort")) begin
      // aborts before the first request, at the first beats and in mid-load
      abort_case(0, 1'b0);
      abort_case(40, 1'b1);
      abort_case(400, 1'b1);
      table_case(1024, 0, 2'b00, set);
    end

    // interleaved starts before the QPP table is complete, back to back with
    // the natural start, well inside the build and around its end (72 cycles
    // at K = 1,024)
    if (run_group("table_wait")) begin
      tight = 1'b1;
      table_wait_case(1024, 31, 64, 15, 32, 1);
      table_wait_case(6144, 263, 480, 301, 96, 40);
      table_wait_case(1032, 905, 774, 905, 258, 2);
      for (int delay = 69; delay <= 74; delay++) table_wait_case(1024, 31, 64, 15, 32, delay);
      tight = 1'b0;
      table_wait_case(1032, 905, 258, 905, 774, 30);
      table_wait_case(8920, 3, 2230, 1003, 6690, 100);
      if (table_waits == 0) fail("no table-wait stall in the table_wait cases");
    end

    // an interleaved half-iteration that brings a new pair itself
    if (run_group("table_wait_first")) begin
      tight = 1'b1;
      table_wait_case(1024, 31, 64, 15, 32, 0);
      tight = 1'b0;
      table_wait_case(1032, 905, 774, 905, 258, 0);
      if (table_waits == 0) fail("no table-wait stall in the table_wait_first cases");
    end

    repeat (10) @(posedge clk);
    if (checks == 0) fail("nothing checked");
    if (errors == 0) $display("PASS tf_ilv: %0d checks, seed %0d", checks, seed);
    else $display("FAIL tf_ilv: %0d errors", errors);
    $finish;
  end

endmodule
