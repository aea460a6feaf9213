// tf_eng against model vectors. The testbench dispatches and loads the jobs of
// a case list, cancels some of them, answers table reads and plays tf_out on
// the res port.

module tf_eng_tb;

  `include "tf_defs.vh"

  localparam MAX_CASES = 64;
  localparam MAX_HALVES = 30;
  localparam TABLE_REGION = 32'h0010_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  // power-on reset, asserted before the first edge
  initial rst_n = 1'b0;

  always #5 clk = ~clk;

  // Drivers change inputs one time unit after the rising edge and look at
  // ready and valid at the falling edge, so they never race the flops.
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // DUT ports
  wire  [  1:0] eng_slot_busy;
  wire  [  1:0] eng_slot_started;
  wire  [  1:0] eng_table_known;
  wire  [  1:0] eng_table_ok;
  logic         cancel_valid = 1'b0;
  logic         cancel_slot = 1'b0;
  wire          eng_cancel_ready;
  logic         job_valid = 1'b0;
  wire          job_ready;
  logic         job_slot = 1'b0;
  logic [743:0] job_word = '0;
  logic         load_valid = 1'b0;
  wire          load_ready;
  logic         load_slot = 1'b0;
  logic [  2:0] load_bank = '0;
  logic [  7:0] load_word = '0;
  logic [191:0] load_data = '0;
  logic         load_tail_valid = 1'b0;
  logic [ 95:0] load_tail_data = '0;
  logic         load_end_valid = 1'b0;
  logic         load_end_slot = 1'b0;
  logic [  3:0] load_end_status = '0;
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
  wire          res_valid;
  logic         res_ready = 1'b0;
  wire  [743:0] res_job;
  wire  [  3:0] res_status;
  wire  [  4:0] res_half_iterations;
  wire  [ 31:0] res_cycles;
  logic [  7:0] res_hard_addr = '0;
  wire  [ 63:0] res_hard_data;
  logic [  9:0] res_llr_addr = '0;
  wire  [127:0] res_llr_data;
  logic         res_release = 1'b0;
  logic [  7:0] qm_abort_mask = '0;

  tf_eng dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .eng_slot_busy          (eng_slot_busy),
      .eng_slot_started       (eng_slot_started),
      .eng_table_known        (eng_table_known),
      .eng_table_ok           (eng_table_ok),
      .cancel_valid           (cancel_valid),
      .cancel_slot            (cancel_slot),
      .eng_cancel_ready       (eng_cancel_ready),
      .job_valid              (job_valid),
      .job_ready              (job_ready),
      .job_slot               (job_slot),
      .job_word               (job_word),
      .load_valid             (load_valid),
      .load_ready             (load_ready),
      .load_slot              (load_slot),
      .load_bank              (load_bank),
      .load_word              (load_word),
      .load_data              (load_data),
      .load_tail_valid        (load_tail_valid),
      .load_tail_data         (load_tail_data),
      .load_end_valid         (load_end_valid),
      .load_end_slot          (load_end_slot),
      .load_end_status        (load_end_status),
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
      .invalidate_valid       (1'b0),
      .invalidate_queue       (3'd0),
      .invalidate_address     (40'd0),
      .invalidate_k           (14'd0),
      .invalidate_all_of_queue(1'b0),
      .res_valid              (res_valid),
      .res_ready              (res_ready),
      .res_job                (res_job),
      .res_status             (res_status),
      .res_half_iterations    (res_half_iterations),
      .res_cycles             (res_cycles),
      .res_hard_addr          (res_hard_addr),
      .res_hard_data          (res_hard_data),
      .res_llr_addr           (res_llr_addr),
      .res_llr_data           (res_llr_data),
      .res_release            (res_release),
      .qm_abort_mask          (qm_abort_mask)
  );

  // ---------------------------------------------------------------------
  // Case list, one line per job: directory load_status abort release_delay table_status cancel

  int            case_count;
  string         case_dir                 [MAX_CASES];
  int            case_load_status         [MAX_CASES];
  int            case_abort               [MAX_CASES];
  int            case_release_delay       [MAX_CASES];
  int            case_table_status        [MAX_CASES];
  int            case_cancel              [MAX_CASES];
  int            case_cancelled           [MAX_CASES];
  int            case_table_requested     [MAX_CASES];
  int            case_k                   [MAX_CASES];
  int            case_half_cap            [MAX_CASES];
  int            case_cycles              [MAX_CASES];
  int            case_done                [MAX_CASES];
  int            case_started             [MAX_CASES];
  longint        case_begin               [MAX_CASES];

  // expected data of the job held in each slot
  int            slot_case                [        2];
  int            slot_k                   [        2];
  int            slot_mode                [        2];
  logic   [23:0] slot_stream              [        2] [0:TF_K_MAX+3];
  logic   [15:0] slot_table               [        2] [0:TF_K_MAX-1];
  int            slot_status              [        2];
  int            slot_load_ended          [        2];
  int            slot_halves              [        2];
  bit            slot_table_bad           [        2];
  bit            slot_aborted             [        2];
  logic   [ 8:0] slot_result              [        2] [0:TF_K_MAX-1];
  int            slot_ext_count           [        2];
  int            slot_ext                 [        2] [1:MAX_HALVES] [0:TF_K_MAX-1];
  int            slot_seen                [        2] [1:MAX_HALVES];
  int            slot_wrong               [        2] [1:MAX_HALVES];
  int            settings                 [string];

  int            errors = 0;
  int            checks = 0;
  int            ext_checks = 0;
  longint        cycle = 0;
  longint        watchdog_limit = 2000000;
  int            seed = 1;
  int            max_print = 10;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    if (errors <= max_print) $display("FAIL %s (cycle %0d)", message, cycle);
  endfunction

  function automatic void fail_always(string message);
    errors++;
    $display("FAIL %s (cycle %0d)", message, cycle);
  endfunction

  // signed hex token, as the model writes negative values with a minus sign
  function automatic int parse_signed_hex(string token);
    int value;
    if (token.len() > 0 && token[0] == "-") begin
      void'($sscanf(token.substr(1, token.len() - 1), "%h", value));
      return -value;
    end
    void'($sscanf(token, "%h", value));
    return value;
  endfunction

  function automatic int read_hex_file(string path, output int values[$]);
    int fd;
    string line;
    string token;
    values.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while ($fgets(
        line, fd
    )) begin
      if ($sscanf(line, "%s", token) == 1) values.push_back(parse_signed_hex(token));
    end
    $fclose(fd);
    return 1;
  endfunction

  function automatic int read_settings(string path);
    int fd;
    string line;
    string name;
    int value;
    settings.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while ($fgets(
        line, fd
    )) begin
      if ($sscanf(line, "%s %h", name, value) == 2) settings[name] = value;
    end
    $fclose(fd);
    return 1;
  endfunction

  // expected data of case n into slot s
  task automatic load_case(int n, int s);
    int values[$];
    string dir;
    string name;
    int value;
    int fd;
    string line;
    dir = case_dir[n];
    if (!read_settings({dir, "/job.txt"})) begin
      fail($sformatf("cannot read %s/job.txt", dir));
      $finish;
    end
    slot_case[s] = n;
    slot_k[s] = settings["k"];
    slot_mode[s] = settings["mode"];
    slot_table_bad[s] = 0;
    slot_aborted[s] = 0;
    case_k[n] = slot_k[s];
    case_half_cap[n] = 2 * settings["cap"];
    void'(read_hex_file({dir, "/streams.hex"}, values));
    if (values.size() != slot_k[s] + 4)
      fail($sformatf("%s: %0d stream entries", dir, values.size()));
    for (int i = 0; i < values.size() && i < TF_K_MAX + 4; i++) slot_stream[s][i] = values[i][23:0];
    if (slot_mode[s] == 1) begin
      void'(read_hex_file({dir, "/table.hex"}, values));
      for (int i = 0; i < values.size() && i < TF_K_MAX; i++) slot_table[s][i] = values[i][15:0];
    end
    fd = $fopen({dir, "/expect.txt"}, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read %s/expect.txt", dir));
      $finish;
    end
    while ($fgets(
        line, fd
    )) begin
      if ($sscanf(line, "%s %h", name, value) == 2) begin
        if (name == "status") slot_status[s] = value;
        if (name == "status") slot_table_bad[s] = (value == TF_STATUS_TABLE);
        if (name == "half_iterations") slot_halves[s] = value;
      end
    end
    $fclose(fd);
    if (case_table_status[n] != 0) slot_table_bad[s] = 1;
    if (case_load_status[n] != 0) begin
      slot_status[s] = case_load_status[n];
      slot_halves[s] = 0;
    end else if (case_table_status[n] != 0) begin
      slot_status[s] = (case_table_status[n] == 1) ? TF_STATUS_WINDOW : TF_STATUS_BUS;
      slot_halves[s] = 0;
    end
    if (read_hex_file({dir, "/result.hex"}, values)) begin
      for (int i = 0; i < values.size() && i < TF_K_MAX; i++) slot_result[s][i] = values[i][8:0];
    end
    slot_ext_count[s] = 0;
    for (int h = 1; h <= MAX_HALVES; h++) begin
      slot_seen[s][h]  = 0;
      slot_wrong[s][h] = 0;
      if (read_hex_file($sformatf("%s/ext%0d.hex", dir, h), values)) begin
        slot_ext_count[s] = h;
        // 9-bit two's complement, or a signed value with a minus sign
        for (int i = 0; i < values.size() && i < TF_K_MAX; i++) begin
          slot_ext[s][h][i] = (values[i] >= 256) ? values[i] - 512 : values[i];
        end
      end
    end
  endtask

  // job word of case n
  function automatic logic [743:0] make_job(int n);
    logic [743:0] word;
    logic [511:0] desc;
    logic [TF_SET_WIDTH-1:0] set;
    logic [TF_JOB_HANDLE_WIDTH-1:0] handle;
    desc = '0;
    desc[TF_D0_CODE_BIT] = settings["code"][0];
    desc[TF_D0_ILV_BIT] = settings["mode"][0];
    desc[TF_D0_FORMAT_LSB+:2] = TF_FORMAT_NATURAL;
    desc[TF_D0_ET_LSB+:2] = settings["et"][1:0];
    desc[32*TF_DW_K+:14] = settings["k"][13:0];
    desc[32*TF_DW_QPP+:14] = settings["f1"][13:0];
    desc[32*TF_DW_QPP+TF_QPP_F2_LSB+:14] = settings["f2"][13:0];
    desc[32*TF_DW_TAG+:32] = n;
    desc[32*TF_DW_TABLE_LO+:32] = TABLE_REGION * (1 + n);
    set = '0;
    set[TF_SET_CORR_LSB+:2] = settings["correction"][1:0];
    set[TF_SET_SCALE_LSB+:5] = settings["scale"][4:0];
    // the cap comes from the queue, from a lower descriptor cap, or from the
    // queue when the descriptor asks for more
    case (n % 3)
      0: set[TF_SET_ITER_LSB+:4] = settings["cap"][3:0];
      1: begin
        // A queue cap of 0 acts as 1, so a descriptor cap of 2 is not lower than it.
        set[TF_SET_ITER_LSB+:4] = (settings["cap"] == 0) ? 4'd0 : 4'd15;
        desc[TF_D0_ITER_LSB+:4] = (settings["cap"] == 0) ? 4'd2 : settings["cap"][3:0];
      end
      default: begin
        set[TF_SET_ITER_LSB+:4] = settings["cap"][3:0];
        desc[TF_D0_ITER_LSB+:4] = 4'd15;
      end
    endcase
    set[TF_SET_CRC_POLY_LSB+:24] = settings["crc_poly"][23:0];
    set[TF_SET_CRC_LEN_LSB+:5] = settings["crc_length"][4:0];
    set[TF_SET_CRC_INIT_LSB+:24] = settings["crc_init"][23:0];
    handle = {3'(n % 8), 4'(n % 16)};
    word = '0;
    word[TF_JOB_HANDLE_LSB+:TF_JOB_HANDLE_WIDTH] = handle;
    word[TF_JOB_DESC_LSB+:TF_DESC_WIDTH] = desc;
    word[TF_JOB_SET_LSB+:TF_SET_WIDTH] = set;
    return word;
  endfunction

  function automatic int job_case(logic [743:0] word);
    return int'(word[TF_JOB_DESC_LSB+32*TF_DW_TAG+:32]);
  endfunction

  function automatic int job_queue(int n);
    return n % 8;
  endfunction

  // ---------------------------------------------------------------------
  // Dispatch and load

  logic [7:0] abort_set = '0;

  always @(posedge clk) qm_abort_mask <= abort_set;

  task automatic wait_ready_job();
    forever begin
      @(negedge clk);
      if (job_ready) break;
    end
    step();
  endtask

  task automatic wait_ready_load();
    forever begin
      @(negedge clk);
      if (load_ready) break;
    end
    step();
  endtask

  task automatic wait_ready_table();
    forever begin
      @(negedge clk);
      if (table_rd_ready) break;
    end
    step();
  endtask

  int table_slot_of_case[MAX_CASES];

  task automatic idle_cycles(int most);
    int gap;
    gap = $urandom_range(most, 0);
    repeat (gap) step();
  endtask

  // cancel state
  int reuse_slot = -1;
  int late_end_slot = -1;
  int late_ends = 0;
  int cancels = 0;
  int refusals = 0;
  int ready_checks = 0;
  int dispatch_done = 0;
  int results_taken = 0;

  task automatic dispatch_and_load(int n);
    int s;
    int k;
    int m;
    int words;
    int sent;
    int cut;
    int extra;
    int taken;
    logic met;
    logic [191:0] data;
    logic [95:0] tail;
    // a free slot, lowest first, or the slot of the last cancel
    forever begin
      @(negedge clk);
      if (!eng_slot_busy[0] || !eng_slot_busy[1]) break;
    end

    step();
    s = eng_slot_busy[0] ? 1 : 0;
    if (reuse_slot >= 0 && !eng_slot_busy[reuse_slot]) s = reuse_slot;
    reuse_slot = -1;

    load_case(n, s);
    table_slot_of_case[n] = s;
    job_word = make_job(n);
    job_slot = s[0];
    job_valid = 1'b1;
    if (late_end_slot >= 0) begin
      // the cancelled job's load end meets this dispatch into its slot
      load_end_valid  = 1'b1;
      load_end_slot   = late_end_slot[0];
      load_end_status = TF_STATUS_OK;
      @(negedge clk);
      met = job_ready && (late_end_slot == s);
      step();
      load_end_valid = 1'b0;
      late_end_slot  = -1;
      if (met) begin
        late_ends++;
      end else begin
        fail_always($sformatf("case %0d: the late load end did not meet the dispatch", n));
        wait_ready_job();
      end
    end else begin
      wait_ready_job();
    end

    job_valid = 1'b0;
    slot_load_ended[s] = 0;
    if (case_abort[n] == 2) abort_set[job_queue(n)] = 1'b1;

    k = slot_k[s];
    m = k / 8;
    words = (m + 7) / 8;
    sent = 0;
    taken = 0;

    cut = -1;
    extra = 0;
    if (case_cancel[n] == 2 || case_cancel[n] == 3) begin
      cut   = $urandom_range(8 * words - 1, 1);
      extra = $urandom_range(3, 0);
    end
    for (int bank = 0; bank < 8 && !(taken && sent >= cut + extra); bank++) begin
      for (int w = 0; w < words && !(taken && sent >= cut + extra); w++) begin
        for (int p = 0; p < 8; p++) begin
          data[24*p+:24] = (8 * w + p < m) ? slot_stream[s][bank*m+8*w+p] : 24'($urandom);
        end
        idle_cycles(2);
        load_valid = 1'b1;
        load_slot  = s[0];
        load_bank  = bank[2:0];
        load_word  = w[7:0];
        load_data  = data;
        wait_ready_load();
        load_valid = 1'b0;
        sent++;

        // cancel during the load, then a few words still in flight
        if (sent == cut) begin
          if (case_cancel[n] == 3) wait_other_free(n, s);
          cancel_job(n, s, taken);
        end
      end
    end

    if (taken && case_cancel[n] == 3) begin
      late_end_slot = s;
      reuse_slot = s;
      return;
    end

    for (int e = 0; e < 4; e++) tail[24*e+:24] = slot_stream[s][k+e];
    idle_cycles(3);
    load_tail_valid = 1'b1;
    load_slot = s[0];
    load_tail_data = tail;
    step();
    load_tail_valid = 1'b0;
    idle_cycles(3);

    if (case_cancel[n] == 5) wait_until(n, s, 3);
    if (case_cancel[n] == 6) wait_other_free(n, s);
    load_end_valid  = 1'b1;
    load_end_slot   = s[0];
    load_end_status = taken ? TF_STATUS_OK : 4'(case_load_status[n]);
    step();
    load_end_valid = 1'b0;

    if (taken) begin
      reuse_slot = s;
      return;
    end
    slot_load_ended[s] = 1;

    // cancel in the cycle the idle sequencer would start the job
    if (case_cancel[n] == 6) begin
      cancel_job(n, s, taken);
      if (taken) reuse_slot = s;
    end

    // A failed load end sent while res is busy leaves the job waiting for
    // the port, and such a job must not be cancelled.
    if (case_cancel[n] == 5) refuse_cancel(n, s, 4);

    // cancel of the preloaded job while the other slot decodes
    if (case_cancel[n] == 1) begin
      wait_until(n, 1 - s, 1);
      if (!eng_slot_started[1-s]) begin
        fail_always($sformatf("case %0d: no decode in slot %0d to cancel under", n, 1 - s));
      end
      refuse_cancel(n, 1 - s, 4);
      cancel_job(n, s, taken);
      if (taken) reuse_slot = s;
    end

    // a cancel that must be refused once the job's table load is issued
    if (case_cancel[n] == 4) begin
      wait_until(n, s, 2);
      if (!case_table_requested[n] && !eng_slot_started[s]) begin
        fail_always($sformatf("case %0d: no table request", n));
      end
      refuse_cancel(n, s, 8);
    end
  endtask

  // ---------------------------------------------------------------------
  // Cancels

  // Wait, at most 200,000 cycles, until slot s is free (what 0), slot s has
  // started or is free (1), the table of case n is requested or slot s has
  // started (2), or res_valid is high (3).
  task automatic wait_until(int n, int s, int what);
    for (int waited = 0; waited < 200000; waited++) begin
      @(negedge clk);
      if (what == 0 && !eng_slot_busy[s]) break;
      if (what == 1 && (eng_slot_started[s] || !eng_slot_busy[s])) break;
      if (what == 2 && (case_table_requested[n] || eng_slot_started[s])) break;
      if (what == 3 && res_valid) break;
    end
    step();
  endtask

  task automatic wait_other_free(int n, int s);
    wait_until(n, 1 - s, 0);
    if (eng_slot_busy[1-s])
      fail_always($sformatf("case %0d: slot %0d never became free", n, 1 - s));
  endtask

  // cancel taken at once, slot freed
  task automatic cancel_job(int n, int s, output int taken);
    cancel_slot  = s[0];
    cancel_valid = 1'b1;
    @(negedge clk);
    taken = eng_cancel_ready;
    step();
    cancel_valid = 1'b0;
    if (!taken) begin
      fail_always($sformatf("case %0d: cancel of slot %0d refused", n, s));
      return;
    end

    cancels++;
    case_cancelled[n] = 1;
    @(negedge clk);
    if (eng_slot_busy[s] || eng_slot_started[s]) begin
      fail_always($sformatf("case %0d: slot %0d still busy after its cancel", n, s));
    end

    step();
  endtask

  task automatic refuse_cancel(int n, int s, int cycles);
    logic wrong;
    cancel_slot  = s[0];
    cancel_valid = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      wrong = eng_cancel_ready;
      step();
      if (wrong) begin
        fail_always($sformatf("case %0d: cancel of slot %0d taken, should be refused", n, s));
        case_cancelled[slot_case[s]] = 1;
        break;
      end
      refusals++;
    end
    cancel_valid = 1'b0;
  endtask

  // Between cancels, cancel_slot alternates so that the reference below
  // checks eng_cancel_ready of both slots.
  always @(posedge clk) begin
    if (!cancel_valid) cancel_slot <= ~cancel_slot;
  end

  // Reference of eng_cancel_ready. A busy slot can be cancelled until it
  // starts, its table is requested, or a failed load or an abort decides its
  // end.
  always @(negedge clk) begin
    if (rst_n) begin
      int   s;
      int   n;
      logic ended;
      logic early;
      logic refuse;
      logic accept;

      s = int'(cancel_slot);
      n = slot_case[s];
      ended = case_done[n] != 0 || (res_valid && job_case(res_job) == n);
      early = slot_load_ended[s] != 0 && (case_load_status[n] != 0 || qm_abort_mask[job_queue(n)]);
      refuse = !eng_slot_busy[s] || eng_slot_started[s] || ended || early ||
          (slot_mode[s] == 1 && case_table_requested[n] != 0);
      accept = eng_slot_busy[s] && !eng_slot_started[s] && !ended && !early && slot_mode[s] == 0;

      if (refuse || accept) ready_checks++;
      if (refuse && eng_cancel_ready) begin
        fail($sformatf("slot %0d, case %0d: eng_cancel_ready high, should be low", s, n));
      end
      if (accept && !eng_cancel_ready) begin
        fail($sformatf("slot %0d, case %0d: eng_cancel_ready low, should be high", s, n));
      end
    end
  end

  // The table verdict of a slot is known only for a table-mode job, and is
  // good when the model finds the table a permutation and its read succeeds.
  // The load of a job whose queue was aborted may end either way.
  always @(negedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < 2; s++) begin
        int n;
        n = slot_case[s];
        if (qm_abort_mask[job_queue(n)]) slot_aborted[s] = 1;
        if (eng_table_ok[s] && !eng_table_known[s])
          fail($sformatf("slot %0d: table verdict good but not known", s));
        if (eng_slot_busy[s] && eng_table_known[s] && slot_mode[s] == 1 && !slot_aborted[s] &&
            eng_table_ok[s] == slot_table_bad[s])
          fail($sformatf("slot %0d, case %0d: table verdict %0d", s, n, eng_table_ok[s]));
        if (eng_slot_busy[s] && eng_table_known[s] && slot_mode[s] != 1)
          fail($sformatf("slot %0d, case %0d: table verdict for a QPP job", s, n));
      end
    end
  end

  // a job starts only after its load end
  always @(negedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < 2; s++) begin
        if (eng_slot_started[s] && !slot_load_ended[s]) begin
          fail($sformatf("slot %0d, case %0d: started before its load end", s, slot_case[s]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Table client

  // a requested table marks its job as no longer cancellable
  always @(posedge clk) begin
    if (rst_n && table_rd_req_valid) begin
      int n;
      n = int'(table_rd_req_addr) / TABLE_REGION - 1;
      if (n >= 0 && n < MAX_CASES) case_table_requested[n] = 1;
    end
  end

  always @(posedge clk) begin
    if (table_rd_req_valid && !table_rd_req_ready && $urandom_range(3, 0) == 0) begin
      table_rd_req_ready <= 1'b1;
    end else begin
      table_rd_req_ready <= 1'b0;
    end
  end

  // Requests are queued as they are taken and answered in order. A refused
  // request answers one beat with REGION, and a bus error marks the middle
  // beat of the table.
  typedef struct {
    int n;
    int first;
    int beats;
  } table_request_t;
  table_request_t table_requests[$];

  always @(posedge clk) begin
    if (table_rd_req_valid && table_rd_req_ready) begin
      table_request_t request;
      request.n = int'(table_rd_req_addr) / TABLE_REGION - 1;
      request.first = (int'(table_rd_req_addr) % TABLE_REGION) / 32;
      request.beats = int'(table_rd_req_beats);
      table_requests.push_back(request);
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      if (table_requests.size() != 0) begin
        table_request_t request;
        int beats;
        int total;
        int s;
        request = table_requests.pop_front();
        s = table_slot_of_case[request.n];
        total = (slot_k[s] + 15) / 16;
        beats = (case_table_status[request.n] == 1) ? 1 : request.beats;
        for (int b = 0; b < beats; b++) begin
          logic [255:0] data;
          int base;
          base = (request.first + b) * 16;
          for (int e = 0; e < 16; e++) begin
            data[16*e+:16] = (base + e < slot_k[s]) ? slot_table[s][base+e] : 16'($urandom);
          end
          step();
          while ($urandom_range(2, 0) == 0) step();
          table_rd_valid = 1'b1;
          table_rd_data = data;
          table_rd_last = (b == beats - 1);
          table_rd_status = (case_table_status[request.n] == 1) ? 2'd1 :
              (case_table_status[request.n] == 2 && request.first + b == total / 2) ? 2'd2 : 2'd0;
          wait_ready_table();
          table_rd_valid = 1'b0;
          table_rd_last  = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Extrinsic of every step against the model, by natural position. Lane l
  // of unit u is index 2u + l on the MAP output buses.
  always @(posedge clk) begin
    if (rst_n && !dut.stall) begin
      for (int i = 0; i < 16; i++) begin
        if (dut.map_out_valid[i]) begin
          int s;
          int h;
          int m;
          int p;
          int got;
          logic [27:0] tag;
          s   = int'(dut.seq_slot);
          h   = int'(dut.itc_half);
          m   = slot_k[s] / 8;
          tag = dut.map_out_tag[28*i+:28];
          p   = int'(tag[27:25]) * m + int'(tag[24:14]);
          got = int'($signed(dut.map_out_extrinsic[9*i+:9]));
          if (i % 2 == 1 && !dut.map_out_valid[i-1]) begin
            fail($sformatf("case %0d half %0d unit %0d: lane 1 valid without lane 0", slot_case[s],
                           h, i / 2));
          end
          if (h >= 1 && h <= slot_ext_count[s]) begin
            ext_checks++;
            slot_seen[s][h]++;
            if (p >= slot_k[s]) begin
              fail($sformatf(
                   "case %0d half %0d unit %0d lane %0d: position %0d beyond K",
                   slot_case[s],
                   h,
                   i / 2,
                   i % 2,
                   p
                   ));
            end else if (got != slot_ext[s][h][p]) begin
              slot_wrong[s][h]++;
              fail($sformatf(
                   "case %0d half %0d unit %0d lane %0d position %0d: extrinsic %0d, model %0d",
                   slot_case[s],
                   h,
                   i / 2,
                   i % 2,
                   p,
                   got,
                   slot_ext[s][h][p]
                   ));
            end
          end
        end
      end
    end
  end

  // Lp of every read, and Ls of half-iteration 1, against the streams. A
  // pair request reads step t on lane 0 and t + 1 on lane 1.
  logic read_pipe_valid[1:4];
  logic read_pipe_pair [1:4];
  int   read_pipe_step [1:4];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 1; i <= 4; i++) read_pipe_valid[i] <= 1'b0;
    end else if (!dut.stall) begin
      read_pipe_valid[1] <= dut.map_read_valid[0];
      read_pipe_pair[1]  <= dut.map_read_pair[0];
      read_pipe_step[1]  <= int'(dut.map_read_step[10:0]);
      for (int i = 2; i <= 4; i++) begin
        read_pipe_valid[i] <= read_pipe_valid[i-1];
        read_pipe_pair[i]  <= read_pipe_pair[i-1];
        read_pipe_step[i]  <= read_pipe_step[i-1];
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !dut.stall && read_pipe_valid[4]) begin
      int s;
      int m;
      int step;
      logic [23:0] entry;
      logic [7:0] lp;
      logic [7:0] ls;
      s = int'(dut.seq_slot);
      m = slot_k[s] / 8;
      for (int i = 0; i < 16; i++) begin
        if (i % 2 == 1 && !read_pipe_pair[4]) continue;
        step = read_pipe_step[4] + i % 2;
        entry = slot_stream[s][(i/2)*m+step];
        lp = dut.u_array.eng_read_lp_s4[8*i+:8];
        ls = dut.u_array.eng_read_ls_s4[8*i+:8];
        if (step >= m) begin
          fail($sformatf("case %0d half %0d: read of step %0d beyond M %0d", slot_case[s],
                         dut.itc_half, step, m));
        end else if (lp !== (dut.half_decoder ? entry[23:16] : entry[15:8])) begin
          fail($sformatf(
               "case %0d half %0d unit %0d lane %0d step %0d: Lp %h, stream %h",
               slot_case[s],
               dut.itc_half,
               i / 2,
               i % 2,
               step,
               lp,
               entry
               ));
        end
        if (dut.u_array.half_first && step < m && ls !== entry[7:0]) begin
          fail($sformatf(
               "case %0d unit %0d lane %0d step %0d: Ls %h, stream %h",
               slot_case[s],
               i / 2,
               i % 2,
               step,
               ls,
               entry
               ));
        end
      end
    end
  end

  // abort during decoding, some cycles after the job's first half-iteration
  always @(posedge clk) begin
    if (dut.seq_ready) case_begin[slot_case[dut.seq_slot]] = cycle;
    if (dut.eng_job_start) begin
      int n;
      n = slot_case[dut.seq_slot];
      case_started[n] = 1;
      if (case_abort[n] == 1) begin
        fork
          begin
            int q;
            q = job_queue(n);
            repeat (300 + $urandom_range(400, 0)) @(posedge clk);
            if (!case_done[n]) abort_set[q] = 1'b1;
          end
        join_none
      end
    end
  end

  // ---------------------------------------------------------------------
  // tf_out: take the end, read the result buffers, release after a delay

  longint res_valid_cycle;

  task automatic take_result();
    int n;
    int s;
    int k;
    int m;
    int status;
    int halves;
    forever begin
      @(negedge clk);
      if (res_valid) break;
    end

    res_valid_cycle = cycle;
    step();
    idle_cycles(4);

    n = job_case(res_job);
    if (case_cancelled[n]) fail_always($sformatf("case %0d: cancelled job reported on res", n));
    s = table_slot_of_case[n];
    status = int'(res_status);
    halves = int'(res_half_iterations);

    res_ready = 1'b1;
    step();
    res_ready = 1'b0;

    case_done[n] = 1;
    case_cycles[n] = int'(res_cycles);
    checks++;

    if (case_abort[n] != 0) begin
      abort_set[job_queue(n)] = 1'b0;
      if (status != TF_STATUS_ABORTED && !(status == slot_status[s] && halves == slot_halves[s])) begin
        fail($sformatf("case %0d: status %0d after abort", n, status));
      end
      $display("case %0d %s: status %0d, %0d half-iterations, %0d cycles", n, case_dir[n], status,
               halves, res_cycles);
      if (status != TF_STATUS_OK && status != TF_STATUS_CRC_FAIL) return;
    end else begin
      if (status != slot_status[s])
        fail_always($sformatf("case %0d: status %0d, model %0d", n, status, slot_status[s]));
      if (halves != slot_halves[s]) begin
        fail_always($sformatf("case %0d: %0d half-iterations, model %0d", n, halves, slot_halves[s]
                    ));
      end
      $display(
          "case %0d %s: status %0d, %0d half-iterations, %0d cycles, %0d from job start to res_valid",
          n, case_dir[n], status, halves, res_cycles,
          case_started[n] ? res_valid_cycle - case_begin[n] : 0);
      for (int h = 1; h <= slot_ext_count[s] && h <= slot_halves[s]; h++) begin
        if (slot_wrong[s][h] != 0) begin
          fail_always($sformatf(
                      "case %0d half %0d: %0d of %0d extrinsics differ",
                      n,
                      h,
                      slot_wrong[s][h],
                      slot_seen[s][h]
                      ));
        end
        if (slot_seen[s][h] != slot_k[s]) begin
          fail_always(
              $sformatf(
              "case %0d half %0d: %0d extrinsics seen, K %0d", n, h, slot_seen[s][h], slot_k[s]));
        end
      end
    end

    if (status != TF_STATUS_OK && status != TF_STATUS_CRC_FAIL) begin
      @(negedge clk);
      if (dut.eng_held)
        fail_always($sformatf("case %0d: status %0d holds a result copy", n, status));
      return;
    end

    // hard decisions and LLRs
    k = slot_k[s];
    m = k / 8;
    for (int word = 0; word < (k + 63) / 64; word++) begin
      res_hard_addr = word[7:0];
      @(posedge clk);
      @(negedge clk);
      for (int i = 0; i < 64; i++) begin
        logic expected;
        expected = (64 * word + i < k) ? slot_result[s][64*word+i][8] : 1'b0;
        if (res_hard_data[i] !== expected) begin
          fail($sformatf(
               "case %0d: hard decision %0d is %b, model %b",
               n,
               64 * word + i,
               res_hard_data[i],
               expected
               ));
        end
      end
    end

    // a pair read gives steps 2p and 2p + 1 of every sub-block
    for (int pair = 0; pair < (m + 1) / 2; pair++) begin
      res_llr_addr = pair[9:0];
      @(posedge clk);
      @(negedge clk);
      for (int h = 0; h < 2; h++) begin
        int t = 2 * pair + h;
        if (t >= m) continue;
        for (int j = 0; j < 8; j++) begin
          if (res_llr_data[64*h+8*j+:8] !== slot_result[s][j*m+t][7:0]) begin
            fail($sformatf(
                 "case %0d: LLR %0d is %0d, model %0d",
                 n,
                 j * m + t,
                 $signed(
                     res_llr_data[64*h+8*j+:8]
                 ),
                 $signed(
                     slot_result[s][j*m+t][7:0]
                 )
                 ));
          end
        end
      end
    end
    step();

    repeat ($urandom_range(case_release_delay[n], 0)) step();
    res_release = 1'b1;
    step();
    res_release = 1'b0;
  endtask

  // coverage of stalls, release holds, preloading and cancels
  int stall_cycles = 0;
  int hold_cycles = 0;
  int preload_words = 0;
  int expect_hold = 0;
  int expect_preload = 0;
  int expect_stall = 0;
  int expect_cancel = 0;

  initial begin
    void'($value$plusargs("expect_hold=%d", expect_hold));
    void'($value$plusargs("expect_preload=%d", expect_preload));
    void'($value$plusargs("expect_stall=%d", expect_stall));
    void'($value$plusargs("expect_cancel=%d", expect_cancel));
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.stall) stall_cycles++;
      if (dut.u_itc.itc_state == 3'd1 && dut.u_itc.half_hold) hold_cycles++;
      if (load_valid && dut.seq_state == 3'd5 && load_slot != dut.seq_slot) preload_words++;
    end
  end

  // ---------------------------------------------------------------------
  // Main

  initial begin
    string list;
    int fd;
    string line;
    string dir;
    int a;
    int b;
    int c;
    int d;
    int e;
    int expected;
    if (!$value$plusargs("list=%s", list)) begin
      $display("FAIL no +list= given");
      $finish;
    end
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_print=%d", max_print));
    void'($value$plusargs("watchdog=%d", watchdog_limit));

    void'($urandom(seed));

    fd = $fopen(list, "r");
    if (fd == 0) begin
      $display("FAIL cannot read %s", list);
      $finish;
    end

    case_count = 0;
    while ($fgets(
        line, fd
    )) begin
      if (line.len() > 0 && line[0] == "#") continue;
      d = 0;
      e = 0;
      if ($sscanf(line, "%s %d %d %d %d %d", dir, a, b, c, d, e) >= 4) begin
        case_dir[case_count] = dir;
        case_load_status[case_count] = a;
        case_abort[case_count] = b;
        case_release_delay[case_count] = c;
        case_table_status[case_count] = d;
        case_cancel[case_count] = e;
        case_cancelled[case_count] = 0;
        case_table_requested[case_count] = 0;
        case_done[case_count] = 0;
        case_started[case_count] = 0;
        case_count++;
      end
    end
    $fclose(fd);
    if (case_count == 0) begin
      $display("FAIL no cases in %s", list);
      $finish;
    end

    repeat (5) step();
    rst_n = 1'b1;
    repeat (3) step();

    // Cancelled jobs never end, so the results are counted once every
    // dispatch and cancel is done.
    fork
      begin
        for (int n = 0; n < case_count; n++) dispatch_and_load(n);
        dispatch_done = 1;
      end
      forever begin
        take_result();
        results_taken++;
      end
    join_none
    forever begin
      @(negedge clk);
      expected = 0;
      for (int n = 0; n < case_count; n++) expected += case_cancelled[n] ? 0 : 1;
      if (dispatch_done && results_taken >= expected) break;
    end

    repeat (20) @(posedge clk);

    if (res_valid) fail_always("res offered after the last expected result");
    for (int n = 0; n < case_count; n++) begin
      if (!case_done[n] && !case_cancelled[n]) fail($sformatf("case %0d never ended", n));
    end
    $display(
        "eng: %0d stall cycles, %0d cycles waiting for a release, %0d words preloaded during a decode",
        stall_cycles, hold_cycles, preload_words);
    if (expect_stall != 0 && stall_cycles == 0) fail_always("no stall was exercised");
    if (expect_hold != 0 && hold_cycles == 0) fail_always("no release wait was exercised");
    if (expect_preload != 0 && preload_words == 0) fail_always("no load overlapped a decode");

    $display("eng: %0d cancels, %0d refused cancel cycles, %0d late load ends, %0d ready checks",
             cancels, refusals, late_ends, ready_checks);
    if (expect_cancel != 0 && (cancels == 0 || refusals == 0 || late_ends == 0)) begin
      fail_always("no cancel, refused cancel or late load end was exercised");
    end

    $display("eng: %0d jobs, %0d result checks, %0d extrinsic checks, %0d errors", case_count,
             checks, ext_checks, errors);
    if (errors == 0 && ext_checks > 0) $display("PASS tf_eng %0d jobs", case_count);
    else $display("FAIL tf_eng %0d errors", errors);
    $finish;
  end

  // event trace
  int trace = 0;
  initial void'($value$plusargs("trace=%d", trace));

  always @(posedge clk) begin
    if (trace != 0) begin
      if (dut.itc_half_start)
        $display("%0d start half %0d stall %b", cycle, dut.itc_half, dut.stall);
      if (dut.map_done[0]) $display("%0d map_done stall %b", cycle, dut.stall);
      if (dut.itc_end_valid && dut.itc_end_ready) $display("%0d end", cycle);
      if (dut.eng_job_start) $display("%0d job start slot %0d", cycle, dut.seq_slot);
    end
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

endmodule
