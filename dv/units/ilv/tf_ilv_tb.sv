// tf_ilv against an integer model

module tf_ilv_tb;

  localparam UNITS = 8;
  localparam WATCHDOG_CYCLES = 400000;
  localparam STALL_PERCENT = 6;
  localparam WRITE_PERCENT = 80;
  localparam MAX_K = 8960;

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
  logic         read_segment = 1'b0;
  logic [ 10:0] read_step = '0;
  wire  [ 71:0] ilv_read_la;
  wire  [ 63:0] ilv_read_ls;
  wire  [223:0] ilv_read_tag;
  logic [  7:0] write_valid = '0;
  logic [223:0] write_tag = '0;
  logic [ 71:0] write_extrinsic = '0;
  logic [ 63:0] write_ls = '0;
  logic [  7:0] write_hard = '0;
  logic [ 63:0] write_llr = '0;
  wire          ilv_stall_request;
  wire  [  7:0] ilv_result_valid;
  wire  [ 87:0] ilv_result_address;
  wire  [  7:0] ilv_result_hard;
  wire  [ 63:0] ilv_result_llr;
  wire          ilv_idle;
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
  int pi                  [MAX_K];
  int pinv                [MAX_K];
  bit pi_ok;
  int memory_la           [    2]                 [MAX_K];
  int memory_ls           [    2]                 [MAX_K];
  bit memory_set          [    2]                 [MAX_K];
  int result_count        [MAX_K];
  int result_hard         [MAX_K];
  int result_llr          [MAX_K];

  // half-iteration in progress
  bit half_running = 1'b0;
  bit half_decoder;
  bit half_mode;
  bit half_copy;
  int read_order          [    $];
  int read_index;
  int write_queue         [    $];
  int pipe_step           [    3] = '{-1, -1, -1};
  int check_step = -1;
  int stall_count;
  int request_count;
  int write_cycles;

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

  // cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // MAP side: reads, writes and the stall, all judged at the clock edge
  always @(posedge clk) begin
    bit unstalled;
    unstalled = !stall;

    if (half_running && unstalled) begin
      pipe_step[2] = pipe_step[1];
      pipe_step[1] = pipe_step[0];
      pipe_step[0] = (read_valid) ? int'(read_step) : -1;
      if (read_valid) read_index++;
      check_step = pipe_step[2];
      if (write_valid != 0) begin
        int step;
        step = write_queue.pop_front();
        write_cycles++;
        for (int unit = 0; unit < UNITS; unit++) begin
          int source, natural, target;
          expected(unit, step, source, natural, target);
          memory_la[!half_copy][target] = int'(write_extrinsic[unit*9+:9]);
          memory_ls[!half_copy][target] = int'(write_ls[unit*8+:8]);
          memory_set[!half_copy][target] = 1'b1;
          result_hard[natural] = int'(write_hard[unit]);
          result_llr[natural] = int'(write_llr[unit*8+:8]);
        end
      end
    end else begin
      check_step = -1;
    end

    if (half_running && write_cycles == M) begin
      half_running = 1'b0;
      read_valid  <= 1'b0;
      write_valid <= 8'h00;
    end

    // stall follows the request by one cycle, plus random stalls
    stall <= ilv_stall_request || ($urandom_range(99) < STALL_PERCENT);
    if (ilv_stall_request) stall_count++;

    // next read, held while stalled
    if (half_running && (unstalled || !read_valid)) begin
      if (read_index < read_order.size() && $urandom_range(9) != 0) begin
        read_valid <= 1'b1;
        read_step  <= 11'(read_order[read_index]);
      end else begin
        read_valid <= 1'b0;
      end
    end

    // next write: a step whose read data came back, held while stalled
    if (half_running && (unstalled || write_valid == 0)) begin
      if (write_queue.size() > 0 && $urandom_range(99) < WRITE_PERCENT) begin
        int step;
        step = write_queue[0];
        write_valid <= 8'hff;
        for (int unit = 0; unit < UNITS; unit++) begin
          int source, natural, target;
          expected(unit, step, source, natural, target);
          write_tag[unit*28+:28]     <= {14'(position(natural)), 14'(position(target))};
          write_extrinsic[unit*9+:9] <= 9'($urandom);
          write_ls[unit*8+:8]        <= 8'($urandom);
          write_hard[unit]           <= 1'($urandom);
          write_llr[unit*8+:8]       <= 8'($urandom);
        end
      end else begin
        write_valid <= 8'h00;
      end
    end
  end

  // read data, visible after three unstalled edges
  always @(negedge clk) begin
    if (check_step >= 0) begin
      for (int unit = 0; unit < UNITS; unit++) begin
        int source, natural, target;
        logic [27:0] tag;
        expected(unit, check_step, source, natural, target);
        tag = ilv_read_tag[unit*28+:28];
        checks++;
        if (tag !== {14'(position(natural)), 14'(position(target))}) begin
          fail($sformatf(
               "unit %0d step %0d tag %h, expected natural %0d target %0d",
               unit,
               check_step,
               tag,
               natural,
               target
               ));
        end
        if (memory_set[half_copy][source]) begin
          if (int'(ilv_read_la[unit*9+:9]) != memory_la[half_copy][source] ||
              int'(ilv_read_ls[unit*8+:8]) != memory_ls[half_copy][source]) begin
            fail($sformatf(
                 "unit %0d step %0d read %0d/%0d at %0d, expected %0d/%0d",
                 unit,
                 check_step,
                 ilv_read_la[unit*9+:9],
                 ilv_read_ls[unit*8+:8],
                 source,
                 memory_la[half_copy][source],
                 memory_ls[half_copy][source]
                 ));
          end
        end
      end
      write_queue.push_back(check_step);
    end

    // natural-order results
    for (int bank = 0; bank < UNITS; bank++) begin
      if (ilv_result_valid[bank]) begin
        int natural;
        natural = bank * M + int'(ilv_result_address[bank*11+:11]);
        if (natural >= K || int'(ilv_result_address[bank*11+:11]) >= M) begin
          fail($sformatf("result at bank %0d address %0d", bank, ilv_result_address[bank*11+:11]));
        end else begin
          result_count[natural]++;
          if (int'(ilv_result_hard[bank]) != result_hard[natural] ||
              int'(ilv_result_llr[bank*8+:8]) != result_llr[natural]) begin
            fail($sformatf(
                 "result at %0d is %0d/%0d, expected %0d/%0d",
                 natural,
                 ilv_result_hard[bank],
                 ilv_result_llr[bank*8+:8],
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

  // Read order of the MAP units. Windows of 32 run from each segment start,
  // backwards within a window, with the two segments alternating.
  task automatic make_read_order();
    int first = (M + 1) / 2;
    int second = M - first;
    read_order.delete();
    for (int window = 0; window * 32 < first; window++) begin
      for (int offset = 31; offset >= 0; offset--) begin
        int step0 = window * 32 + offset;
        int step1 = window * 32 + offset;
        if (step0 < first) read_order.push_back(step0);
        if (step1 < second) read_order.push_back(first + step1);
      end
    end
  endtask

  task automatic run_half(input bit decoder, input bit mode, input bit copy, input bit table_set,
                          input bit check, input int f1, input int f2);
    int idle_wait;
    @(posedge clk);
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
    make_read_order();
    read_index = 0;
    write_queue.delete();
    write_cycles = 0;
    pipe_step = '{-1, -1, -1};
    half_running = 1'b1;
    while (half_running) @(posedge clk);

    idle_wait = 0;
    while (!ilv_idle) begin
      @(posedge clk);
      idle_wait++;
    end

    repeat (2) @(posedge clk);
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
  endtask

  task automatic forget_memory();
    for (int index = 0; index < MAX_K; index++) begin
      memory_set[0][index] = 1'b0;
      memory_set[1][index] = 1'b0;
    end
  endtask

  // QPP half-iterations, natural, interleaved with the check, natural again
  task automatic qpp_case(input int k, input int f1, input int f2);
    bit seen[MAX_K];
    forget_memory();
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

    if (!pi_ok) $display("FAIL qpp_case called with a pair that does not permute");
    run_half(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, f1, f2);
    run_half(1'b1, 1'b0, 1'b1, 1'b0, 1'b1, f1, f2);
    if (ilv_perm_error) fail($sformatf("K %0d f1 %0d f2 %0d flagged as no permutation", k, f1, f2));
    run_half(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, f1, f2);
    $display("qpp K %0d f1 %0d f2 %0d: %0d stall requests", k, f1, f2, stall_count);
  endtask

  // QPP pair checked by the interleaved half-iteration, no reads needed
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
    ilv_check <= 1'b0;
    @(posedge clk);
    ilv_start <= 1'b0;

    repeat (M + 20) @(posedge clk);
    ilv_start   <= 1'b1;
    ilv_decoder <= 1'b1;
    ilv_check   <= 1'b1;
    @(posedge clk);
    ilv_start <= 1'b0;

    waited = 0;
    while (!ilv_perm_error && waited < 50) begin
      @(posedge clk);
      waited++;
    end

    if (ilv_perm_error == pi_ok)
      fail($sformatf(
           "K %0d f1 %0d f2 %0d permutes %0b but error %0b", k, f1, f2, pi_ok, ilv_perm_error));
    $display("qpp check K %0d f1 %0d f2 %0d: permutes %0b, error %0b", k, f1, f2, pi_ok,
             ilv_perm_error);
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
    end else begin
      // every unit of a step writes the same bank, and so do runs of M / 8
      // consecutive steps
      for (int unit = 0; unit < UNITS; unit++) begin
        for (int step = 0; step < M; step++) begin
          pi[unit*M+step] = (step / (M / 8)) * M + 8 * (step % (M / 8)) + unit;
        end
      end
    end
    for (int index = 0; index < K; index++) pinv[pi[index]] = index;
    table_memory = new[K];
    for (int index = 0; index < K; index++) table_memory[index] = pi[index];

    load_table(2, 1'b0, 64'h12_3456_7800 + longint'(k) * 64, held, 1'b0, 0, 1'b1, set);
    run_half(1'b0, 1'b1, 1'b0, set, 1'b0, 0, 0);
    run_half(1'b1, 1'b1, 1'b1, set, 1'b0, 0, 0);
    run_half(1'b0, 1'b1, 1'b0, set, 1'b0, 0, 0);
    $display("table K %0d kind %0d: %0d stall requests", k, kind, stall_count);
  endtask

  initial begin
    bit set;
    bit other_set;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    // QPP pairs of the LTE table
    stall_count = 0;
    qpp_case(40, 3, 10);
    qpp_case(48, 7, 12);
    qpp_case(104, 7, 26);
    qpp_case(1008, 55, 84);
    qpp_case(6144, 263, 480);
    qpp_case(8960, 3, 140);
    qpp_case(8920, 3, 2230);
    qpp_check_case(6144, 3, 480);
    qpp_check_case(40, 5, 10);
    qpp_check_case(1024, 31, 62);
    qpp_check_case(6144, 263, 480);
    qpp_case(1024, 31, 64);

    // random tables, and a table that sends every unit of a step to one bank
    stall_count = 0;
    table_case(1024, 0, 2'b00, set);
    stall_count = 0;
    table_case(40, 0, {set, !set}, other_set);
    if (other_set == set) fail("load ignored the held set");
    table_case(104, 0, 2'b00, set);
    table_case(1000, 0, 2'b00, set);
    table_case(8960, 0, 2'b00, set);
    stall_count = 0;
    table_case(512, 1, 2'b00, set);
    if (stall_count == 0) fail("one-bank table never asked for a stall");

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

    // aborts before the first request, at the first beats and in mid-load
    abort_case(0, 1'b0);
    abort_case(40, 1'b1);
    abort_case(400, 1'b1);
    table_case(1024, 0, 2'b00, set);

    repeat (10) @(posedge clk);
    if (errors == 0) $display("PASS tf_ilv: %0d read checks, seed %0d", checks, seed);
    else $display("FAIL tf_ilv: %0d errors", errors);
    $finish;
  end

endmodule
