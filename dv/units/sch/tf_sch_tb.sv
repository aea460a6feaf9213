// tf_sch testbench
module tf_sch_tb;

  `include "tf_defs.vh"

  localparam QUEUES = 8;
  localparam ENGINES = 4;
  localparam SLOTS = 8;
  localparam JW = 744;
  localparam SET_LSB = 7 + 512;
  localparam IDLE_LIMIT = 16;
  localparam MAX_JOBS = 400000;

  // slot states of the fake engines
  localparam EMPTY = 0;
  localparam LOADING = 1;
  localparam LOADED = 2;
  localparam RUNNING = 3;
  localparam DONE = 4;

  string mode;
  int seed;
  int cycles;
  int warmup;
  int errors = 0;
  int cycle = 0;

  bit clk = 0;
  bit rst_n = 1;
  // power-on reset, asserted before the first edge
  initial rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT inputs, all changed with nonblocking assignments
  logic [   QUEUES-1:0] qm_head_valid;
  logic [QUEUES*JW-1:0] qm_head_job;
  logic [ QUEUES*8-1:0] qm_weight;
  logic [ QUEUES*4-1:0] qm_inflight_cap;
  logic [   QUEUES-1:0] qm_latency_class;
  logic [         15:0] qm_drr_quantum;
  logic [          7:0] qm_half_iteration_cost;
  logic [         15:0] qm_correction_clamp;
  logic [    SLOTS-1:0] eng_slot_busy;
  logic [    SLOTS-1:0] eng_slot_started;
  logic [    SLOTS-1:0] cancel_allowed;
  logic                 cmd_ready;
  logic [   QUEUES-1:0] return_slot_full;
  logic                 end_valid;
  logic                 end_ready;
  logic [          6:0] end_handle;
  logic [         31:0] end_used_cycles;
  logic                 enc_job_ready;
  logic                 enc_unit_busy;
  logic                 dmp_job_ready;
  logic                 dmp_unit_busy;

  wire  [   QUEUES-1:0] sch_head_pop;
  wire  [  ENGINES-1:0] sch_job_valid;
  wire                  sch_job_slot;
  wire  [       JW-1:0] sch_job_word;
  wire  [  ENGINES-1:0] sch_cancel_valid;
  wire                  sch_cancel_slot;
  wire  [  ENGINES-1:0] eng_cancel_ready;
  wire                  cmd_valid;
  wire  [       JW-1:0] cmd_job;
  wire  [          1:0] cmd_engine;
  wire                  cmd_slot;
  wire                  cmd_cancel;
  wire                  sch_return_valid;
  wire                  sch_return_ready;
  wire  [       JW-1:0] sch_return_job;
  wire                  sch_invalidate_valid;
  wire  [          2:0] sch_invalidate_queue;
  wire  [         39:0] sch_invalidate_address;
  wire  [         13:0] sch_invalidate_k;
  wire                  sch_enc_job_valid;
  wire  [       JW-1:0] sch_enc_job_word;
  wire                  sch_dmp_job_valid;
  wire  [       JW-1:0] sch_dmp_job_word;

  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_cancel
      assign eng_cancel_ready[engine] = cancel_allowed[2*engine+sch_cancel_slot];
    end
  endgenerate

  assign sch_return_ready = !return_slot_full[sch_return_job[6:4]];

  tf_sch dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .qm_head_valid         (qm_head_valid),
      .qm_head_job           (qm_head_job),
      .sch_head_pop          (sch_head_pop),
      .qm_weight             (qm_weight),
      .qm_inflight_cap       (qm_inflight_cap),
      .qm_latency_class      (qm_latency_class),
      .qm_drr_quantum        (qm_drr_quantum),
      .qm_half_iteration_cost(qm_half_iteration_cost),
      .qm_correction_clamp   (qm_correction_clamp),
      .eng_slot_busy         (eng_slot_busy),
      .eng_slot_started      (eng_slot_started),
      .sch_job_valid         (sch_job_valid),
      .sch_job_slot          (sch_job_slot),
      .sch_job_word          (sch_job_word),
      .sch_cancel_valid      (sch_cancel_valid),
      .sch_cancel_slot       (sch_cancel_slot),
      .eng_cancel_ready      (eng_cancel_ready),
      .cmd_valid             (cmd_valid),
      .cmd_ready             (cmd_ready),
      .cmd_job               (cmd_job),
      .cmd_engine            (cmd_engine),
      .cmd_slot              (cmd_slot),
      .cmd_cancel            (cmd_cancel),
      .sch_enc_job_valid     (sch_enc_job_valid),
      .enc_job_ready         (enc_job_ready),
      .sch_enc_job_word      (sch_enc_job_word),
      .enc_unit_busy         (enc_unit_busy),
      .sch_dmp_job_valid     (sch_dmp_job_valid),
      .dmp_job_ready         (dmp_job_ready),
      .sch_dmp_job_word      (sch_dmp_job_word),
      .dmp_unit_busy         (dmp_unit_busy),
      .sch_return_valid      (sch_return_valid),
      .sch_return_ready      (sch_return_ready),
      .sch_return_job        (sch_return_job),
      .end_valid             (end_valid),
      .end_ready             (end_ready),
      .end_handle            (end_handle),
      .end_used_cycles       (end_used_cycles),
      .sch_invalidate_valid  (sch_invalidate_valid),
      .sch_invalidate_queue  (sch_invalidate_queue),
      .sch_invalidate_address(sch_invalidate_address),
      .sch_invalidate_k      (sch_invalidate_k)
  );

  // Jobs

  int job_count = 0;
  int job_queue[MAX_JOBS];
  int job_sequence[MAX_JOBS];
  int job_entry[MAX_JOBS];
  int job_k[MAX_JOBS];
  int job_e[MAX_JOBS];
  int job_modulation[MAX_JOBS];
  int job_format[MAX_JOBS];
  int job_op[MAX_JOBS];
  int job_desc_iter[MAX_JOBS];
  int job_queue_iter[MAX_JOBS];
  bit job_table[MAX_JOBS];
  bit job_reuse[MAX_JOBS];
  bit job_early_end[MAX_JOBS];
  int job_status[MAX_JOBS];
  longint job_table_address[MAX_JOBS];
  int job_dispatches[MAX_JOBS];
  int job_ends[MAX_JOBS];
  int job_preempts[MAX_JOBS];
  bit job_withdrawn[MAX_JOBS];

  function automatic logic [JW-1:0] job_word(int id);
    logic [JW-1:0] word;
    word = '0;
    word[6:0] = {job_queue[id][2:0], job_entry[id][3:0]};
    word[7+:32] = {
      12'd0, job_desc_iter[id][3:0], 11'd0, job_reuse[id], job_table[id], 1'b0, job_op[id][1:0]
    };
    word[7+32*TF_DW_K+:14] = job_k[id][13:0];
    word[7+32*TF_DW_E+:20] = job_e[id][19:0];
    word[7+TF_D0_MOD_LSB+:3] = job_modulation[id][2:0];
    word[7+TF_D0_FORMAT_LSB+:2] = job_format[id][1:0];
    word[7+32*TF_DW_TAG+:32] = id;
    word[7+32*TF_DW_TABLE_LO+:32] = {job_table_address[id][31:5], 5'd0};
    word[7+32*TF_DW_TABLE_HI+:8] = job_table_address[id][39:32];
    word[SET_LSB+TF_SET_ITER_LSB+:4] = job_queue_iter[id][3:0];
    word[SET_LSB+TF_SET_LATENCY_BIT] = qm_latency_class[job_queue[id]];
    return word;
  endfunction

  function automatic int word_id(logic [JW-1:0] word);
    return int'(word[7+32*TF_DW_TAG+:32]);
  endfunction

  // Queue heads: a FIFO of fetched jobs and the return slot in front

  int weight[QUEUES];
  int cap[QUEUES];
  bit latency[QUEUES];
  int queue_iter[QUEUES];
  int fifo[QUEUES][$];
  int return_slot[QUEUES];
  int next_sequence[QUEUES];
  int first_sequence_seen[QUEUES];
  bit [15:0] entry_used[QUEUES];
  int inflight[QUEUES];
  bit backlogged[QUEUES];
  int post_gap[QUEUES];
  int unit_percent[QUEUES];
  bit active[QUEUES];
  int post_limit[QUEUES];
  int posted[QUEUES];
  int fixed_k[QUEUES];
  int fixed_op;
  bit generating = 1;
  int withdraw_pause = 0;
  int withdrawals = 0;
  bit head_withdrawn = 0;

  function automatic int head_id(int queue);
    if (return_slot[queue] >= 0) return return_slot[queue];
    if (fifo[queue].size() > 0) return fifo[queue][0];
    return -1;
  endfunction

  function automatic int free_entry(int queue);
    for (int entry = 0; entry < 16; entry++) if (!entry_used[queue][entry]) return entry;
    return -1;
  endfunction

  // a status that ends a job without results
  function automatic int error_status();
    int pick = $urandom_range(0, 4);
    case (pick)
      0: return TF_STATUS_TABLE;
      1: return TF_STATUS_WINDOW;
      2: return TF_STATUS_HARQ;
      3: return TF_STATUS_BUS;
      default: return TF_STATUS_ABORTED;
    endcase
  endfunction

  function automatic bit has_results(int status);
    return status == TF_STATUS_OK || status == TF_STATUS_CRC_FAIL;
  endfunction

  function automatic void new_job(int queue);
    int id = job_count;
    int entry = free_entry(queue);
    if (entry < 0 || id >= MAX_JOBS) return;
    job_count++;
    entry_used[queue][entry] = 1;
    job_queue[id] = queue;
    job_sequence[id] = next_sequence[queue]++;
    job_entry[id] = entry;
    job_k[id] = 8 * $urandom_range(32, 256);
    if (mode == "dr18") job_k[id] = (queue % 2 == 0) ? 1024 : 6144;
    if (mode == "load" && queue == 0) job_k[id] = 40;
    if (fixed_k[queue] != 0) job_k[id] = fixed_k[queue];
    job_op[id] = TF_OP_DECODE;
    job_e[id] = 0;
    job_modulation[id] = 0;
    job_format[id] = TF_FORMAT_NATURAL;
    if ($urandom_range(0, 99) < unit_percent[queue]) begin
      job_op[id] = $urandom_range(0, 1) ? TF_OP_ENCODE : TF_OP_DEMAP;
    end
    if (mode == "error_unit") begin
      // Short unit jobs, so that the shares settle within the run. A unit
      // job ends after its charge has landed, as it waits for its input.
      job_op[id] = fixed_op;
      if (job_op[id] == TF_OP_ENCODE) begin
        job_e[id] = $urandom_range(1, 2000);
      end else begin
        job_modulation[id] = $urandom_range(0, 4);
        job_e[id] = 2 * (job_modulation[id] + 1) * $urandom_range(32, 400);
      end
    end else if (job_op[id] == TF_OP_ENCODE) begin
      job_e[id] = $urandom_range(0, 3) == 0 ? $urandom_range(1, 1048575) : $urandom_range(1, 20000);
    end else if (job_op[id] == TF_OP_DEMAP) begin
      job_format[id] = TF_FORMAT_SYMBOLS;
      job_modulation[id] = $urandom_range(0, 4);
      job_e[id] = 2 * (job_modulation[id] + 1) *
          ($urandom_range(0, 3) == 0 ? $urandom_range(1, 524287 / (job_modulation[id] + 1)) :
           $urandom_range(1, 5000));
    end else if (mode == "mixed" || mode == "load") begin
      // decode input from a circular buffer, in natural order or as symbols
      job_format[id] = $urandom_range(0, 2);
      if (job_format[id] == TF_FORMAT_CIRCULAR) begin
        job_e[id] = $urandom_range(0, 3) == 0 ? $urandom_range(1, 1048575) :
            $urandom_range(1, 20000);
      end else if (job_format[id] == TF_FORMAT_SYMBOLS) begin
        job_modulation[id] = $urandom_range(0, 4);
        job_e[id] = 2 * (job_modulation[id] + 1) *
            $urandom_range(0, 524287 / (job_modulation[id] + 1));
      end
    end
    // the longest fill, E = 2^20 - 1 at K = 40
    if (mode == "load" && queue == 0 && job_op[id] == TF_OP_DECODE) begin
      job_format[id] = TF_FORMAT_CIRCULAR;
      job_e[id] = 1048575;
    end
    job_queue_iter[id] = queue_iter[queue];
    job_desc_iter[id] = 0;
    job_table[id] = 0;
    job_reuse[id] = 0;
    job_early_end[id] = 0;
    job_table_address[id] = 0;
    if (mode == "mixed") begin
      if ($urandom_range(0, 3) == 0) job_desc_iter[id] = $urandom_range(1, 15);
      job_table[id] = $urandom_range(0, 2) == 0;
      job_reuse[id] = $urandom_range(0, 1);
      job_table_address[id] = (longint'($urandom_range(0, 255)) << 32) |
          (longint'($urandom()) & 64'hffff_ffe0);
      job_early_end[id] = $urandom_range(0, 15) == 0;
    end
    job_status[id] = job_early_end[id] ? error_status() : TF_STATUS_OK;
    if (mode == "mixed" && !job_early_end[id] && $urandom_range(0, 7) == 0) begin
      job_status[id] = $urandom_range(0, 1) ? TF_STATUS_CRC_FAIL : error_status();
    end
    if ((mode == "error_decode" || mode == "error_unit") && queue == 0) begin
      job_status[id] = error_status();
    end else if (mode == "error_decode" || mode == "error_unit") begin
      job_status[id] = $urandom_range(0, 3) == 0 ? TF_STATUS_CRC_FAIL : TF_STATUS_OK;
    end
    posted[queue]++;
    job_dispatches[id] = 0;
    job_ends[id] = 0;
    job_preempts[id] = 0;
    job_withdrawn[id] = 0;
    fifo[queue].push_back(id);
  endfunction

  // Fake engines. Slot s of engine e is index 2e + s. Jobs decode in
  // dispatch order, one per engine at a time.

  int slot_state[SLOTS];
  int slot_job[SLOTS];
  int slot_timer[SLOTS];
  longint slot_order[SLOTS];
  int slot_run_cycles[SLOTS];
  int engine_preempts[ENGINES];
  longint dispatch_order = 0;

  typedef struct {
    int handle;
    int used;
    int id;
  } end_report_t;
  end_report_t end_reports[$];

  // Corrections to come, in end order. Every charged job is corrected by its
  // charge less the cycles it used, whatever its status.
  typedef struct {
    int id;
    int difference;
  } correction_t;
  correction_t expected_corrections[$];

  typedef struct {
    bit cancel;
    int id;
    int slot;
  } command_t;
  command_t expected_commands[$];
  int expected_returns[$];

  // Fake encoder (unit 0) and demap job unit (unit 1)
  localparam UNIT_IDLE = 0;
  localparam UNIT_RUNNING = 1;
  localparam UNIT_ENDING = 2;
  int unit_state[2];
  int unit_job[2];
  int unit_timer[2];
  int unit_cycles[2];
  int expected_unit[2][$];
  int unit_dispatches = 0;
  int handle_job[128];
  int charges_checked = 0;

  // Cycle model of the engine. P is the pipeline constant of the MAP unit
  // (doc/map.rst), and the reset value of HALF_ITER_COST is W + P + 10.
  localparam int MAP_PIPELINE = 23;
  localparam int BARRIER_CYCLES = 10;
  localparam int HALF_ITER_COST = TF_WINDOW_LENGTH + MAP_PIPELINE + BARRIER_CYCLES;

  // QPP with M = K / 8 odd paces the interleaved half-iterations
  function automatic bit paced(int k, bit table_mode);
    return !table_mode && (k / 8) % 2 == 1;
  endfunction

  function automatic int decode_charge(int k, bit table_mode, int iterations, int cost);
    int halves = 2 * iterations + (paced(k, table_mode) ? iterations : 0);
    return halves * ((k <= 1024 ? k / 8 : k / 16) + cost);
  endfunction

  // A decode job read through a circular buffer holds the load path for
  // ceil(E / 16) cycles and the fixed part, and is charged that when it is
  // more than its decode.
  function automatic int expected_charge(int id);
    int engine;
    int load;
    if (job_op[id] == TF_OP_ENCODE) return job_k[id] / 8 + (job_e[id] + 7) / 8;
    if (job_op[id] == TF_OP_DEMAP) return job_e[id] / (2 * (job_modulation[id] + 1));
    engine = decode_charge(
        job_k[id],
        job_table[id],
        (job_desc_iter[id] != 0 && job_desc_iter[id] < job_queue_iter[id]) ?
                         job_desc_iter[id] : job_queue_iter[id],
        int'(qm_half_iteration_cost)
    );
    if (job_format[id] == TF_FORMAT_NATURAL) return engine;
    load = (job_e[id] + 15) / 16 + TF_LOAD_PATH_FIXED;
    return load > engine ? load : engine;
  endfunction

  // measurement
  longint run_cycles[QUEUES];
  longint share_cycles_total;
  int idle_count = 0;
  int idle_max = 0;
  int preemptions = 0;
  int invalidations = 0;
  bit invalidate_expected = 0;
  int invalidate_id = 0;
  int dispatch_total = 0;
  int end_total = 0;
  int early_ends = 0;
  int corrections = 0;
  int correction_largest = 0;
  int corrections_clamped = 0;

  function automatic int oldest_open_slot(int engine);
    int best = -1;
    for (int slot = 2 * engine; slot < 2 * engine + 2; slot++) begin
      if (slot_state[slot] == LOADING || slot_state[slot] == LOADED ||
          slot_state[slot] == RUNNING) begin
        if (best < 0 || slot_order[slot] < slot_order[best]) best = slot;
      end
    end
    return best;
  endfunction

  // Engine cycles of one half-iteration, the MAP units' W n0 + 2 ceil(L0 / 2)
  // + P plus 10 for the barrier and the next start. A single window shorter
  // than 64 steps gets a slot of W rounded up to even. A paced half-iteration
  // stalls every other cycle of its MAP run.
  function automatic int half_iteration_cycles(int k, bit paced_run = 0);
    int length = k / 8;
    int window;
    int segment;
    int windows;
    int last;
    int slot;
    if (length <= TF_SHORT_SUBBLOCK_MAX) begin
      window  = length < TF_SHORT_WINDOW_LENGTH ? length : TF_SHORT_WINDOW_LENGTH;
      segment = length;
    end else begin
      window  = TF_WINDOW_LENGTH;
      segment = (length + 1) / 2;
    end

    windows = (segment + window - 1) / window;
    last = segment - window * (windows - 1);
    slot = 2 * ((window + 1) / 2);
    return (paced_run ? 2 : 1) * (slot * windows + 2 * ((last + 1) / 2) + MAP_PIPELINE) +
        BARRIER_CYCLES;
  endfunction

  // A job at its cap runs iterations of one natural and one interleaved pass
  function automatic int cap_cycles(int k, bit table_mode, int iterations);
    return iterations * (half_iteration_cycles(k) + half_iteration_cycles(k, paced(k, table_mode)));
  endfunction

  function automatic int decode_cycles(int id);
    int iterations;
    int halves;
    iterations = (job_desc_iter[id] != 0 && job_desc_iter[id] < job_queue_iter[id]) ?
        job_desc_iter[id] : job_queue_iter[id];
    // jobs of the dr18 and error_decode modes always run to their cap
    if (mode == "dr18" || mode == "error_decode") begin
      return cap_cycles(job_k[id], job_table[id], iterations);
    end

    halves = $urandom_range(1, 2 * iterations);
    return halves * ((job_k[id] <= 1024 ? job_k[id] / 8 : job_k[id] / 16) + 30) + 10;
  endfunction

  // a weight of 0 acts as 1
  function automatic int share_weight(int queue);
    return weight[queue] == 0 ? 1 : weight[queue];
  endfunction

  task automatic fail(string text);
    $display("FAIL tf_sch %s cycle %0d: %s", mode, cycle, text);
    errors++;
    if (errors > 20) $finish;
  endtask

  // One cycle of the environment. Every handshake of the cycle that ends at
  // this edge is taken from the values before the edge. Then the model moves
  // on and sets the DUT inputs of the next cycle.
  task automatic step();
    int pops = 0;
    int free_slots;
    int eligible;
    int id;
    int slot;

    // pops
    for (int queue = 0; queue < QUEUES; queue++) begin
      if (sch_head_pop[queue]) begin
        pops++;
        id = head_id(queue);
        if (!qm_head_valid[queue] || id < 0) begin
          fail($sformatf("pop of queue %0d without a head", queue));
        end else begin
          if (return_slot[queue] == id) begin
            return_slot[queue] = -1;
          end else begin
            void'(fifo[queue].pop_front());
            if (job_sequence[id] != first_sequence_seen[queue] + 1) begin
              fail($sformatf(
                   "queue %0d dispatched sequence %0d after %0d",
                   queue,
                   job_sequence[id],
                   first_sequence_seen[queue]
                   ));
            end
            first_sequence_seen[queue] = job_sequence[id];
          end
          inflight[queue]++;
          if (inflight[queue] > cap[queue]) begin
            fail($sformatf(
                 "queue %0d has %0d jobs in flight over its cap %0d",
                 queue,
                 inflight[queue],
                 cap[queue]
                 ));
          end
          handle_job[{job_queue[id][2:0], job_entry[id][3:0]}] = id;
          if (job_op[id] == TF_OP_ENCODE) expected_unit[0].push_back(id);
          else if (job_op[id] == TF_OP_DEMAP) expected_unit[1].push_back(id);
          else expected_commands.push_back('{0, id, -1});
        end
      end
    end
    if (pops > 1) fail("two pops in one cycle");

    // preemption at the engine
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (sch_cancel_valid[engine] && eng_cancel_ready[engine]) begin
        slot = 2 * engine + sch_cancel_slot;
        id   = slot_job[slot];
        preemptions++;
        job_preempts[id]++;
        if (latency[job_queue[id]]) fail($sformatf("latency job %0d preempted", id));
        if (slot_state[slot] != LOADING && slot_state[slot] != LOADED) begin
          fail($sformatf("preempted job %0d has started", id));
        end
        engine_preempts[engine]++;
        if (engine_preempts[engine] > 1) begin
          fail($sformatf("engine %0d preempted twice during one running job", engine));
        end
        slot_state[slot] = EMPTY;
        inflight[job_queue[id]]--;
        expected_commands.push_back('{1, id, slot});
        expected_returns.push_back(id);
      end
    end

    // load commands and dispatch
    if (cmd_valid && cmd_ready) begin
      if (expected_commands.size() == 0) begin
        fail("load command that nothing expected");
      end else begin
        command_t command = expected_commands.pop_front();
        id   = word_id(cmd_job);
        slot = 2 * cmd_engine + cmd_slot;
        if (cmd_cancel != command.cancel || id != command.id || cmd_job != job_word(
                command.id
            )) begin
          fail($sformatf(
               "load command for job %0d cancel %0d, expected job %0d cancel %0d",
               id,
               cmd_cancel,
               command.id,
               command.cancel
               ));
        end else if (command.cancel) begin
          if (slot != command.slot) fail("cancel names the wrong slot");
          if (|sch_job_valid) fail("engine dispatch with a cancel");
        end else begin
          if (sch_job_valid != (4'b1 << cmd_engine) || sch_job_slot != cmd_slot ||
              sch_job_word != cmd_job) begin
            fail("engine dispatch does not match the load command");
          end
          if (slot_state[slot] != EMPTY) fail($sformatf("dispatch into busy slot %0d", slot));
          slot_state[slot] = LOADING;
          slot_job[slot]   = id;
          slot_timer[slot] = $urandom_range(12, 120);
          slot_order[slot] = dispatch_order++;
          job_dispatches[id]++;
          dispatch_total++;
          if (job_table[id] && !job_reuse[id]) begin
            invalidate_expected = 1;
            invalidate_id = id;
          end
        end
      end
    end else if (|sch_job_valid) begin
      fail("engine dispatch without a load command");
    end

    // unit jobs
    for (int unit = 0; unit < 2; unit++) begin
      bit offered = unit == 0 ? sch_enc_job_valid : sch_dmp_job_valid;
      bit ready = unit == 0 ? enc_job_ready : dmp_job_ready;
      logic [JW-1:0] word = unit == 0 ? sch_enc_job_word : sch_dmp_job_word;
      if (offered && ready) begin
        id = word_id(word);
        if (expected_unit[unit].size() == 0 || expected_unit[unit][0] != id || word != job_word(
                id
            )) begin
          fail($sformatf("unexpected job %0d on the port of unit %0d", id, unit));
        end else begin
          void'(expected_unit[unit].pop_front());
          if (unit_state[unit] != UNIT_IDLE)
            fail($sformatf("job %0d given to busy unit %0d", id, unit));
          unit_state[unit] = UNIT_RUNNING;
          unit_job[unit] = id;
          unit_cycles[unit] = $urandom_range(5, 300);
          unit_timer[unit] = unit_cycles[unit];
          // The unit runs for exactly its charge, or a quarter longer for
          // the failing jobs of queue 0.
          if (mode == "error_unit") begin
            unit_cycles[unit] = expected_charge(id);
            if (job_queue[id] == 0) unit_cycles[unit] += unit_cycles[unit] / 4;
            unit_timer[unit] = unit_cycles[unit] - 1;
          end
          job_dispatches[id]++;
          dispatch_total++;
          unit_dispatches++;
          if (unit == 0 && job_table[id] && !job_reuse[id]) begin
            invalidate_expected = 1;
            invalidate_id = id;
          end
        end
      end
    end

    // returns
    if (sch_return_valid && sch_return_ready) begin
      id = word_id(sch_return_job);
      if (expected_returns.size() == 0 || expected_returns[0] != id || sch_return_job != job_word(
              id
          )) begin
        fail($sformatf("unexpected return of job %0d", id));
      end else begin
        void'(expected_returns.pop_front());
        return_slot[job_queue[id]] = id;
      end
    end

    // end reports
    if (end_valid && end_ready) begin
      end_report_t report = end_reports.pop_front();
      id = report.id;
      job_ends[id]++;
      if (!latency[job_queue[id]]) begin
        expected_corrections.push_back('{id, expected_charge(id) - report.used});
      end
      end_total++;
      inflight[job_queue[id]]--;
      entry_used[job_queue[id]][job_entry[id]] = 0;
      for (int unit = 0; unit < 2; unit++) begin
        if (unit_state[unit] == UNIT_ENDING && unit_job[unit] == id) unit_state[unit] = UNIT_IDLE;
      end
    end

    // units run and end
    for (int unit = 0; unit < 2; unit++) begin
      if (unit_state[unit] == UNIT_RUNNING) begin
        if (cycle >= warmup && cycle < cycles) run_cycles[job_queue[unit_job[unit]]]++;
        if (unit_timer[unit] > 0) begin
          unit_timer[unit]--;
        end else begin
          unit_state[unit] = UNIT_ENDING;
          id = unit_job[unit];
          end_reports.push_back('{{job_queue[id][2:0], job_entry[id][3:0]}, unit_cycles[unit], id});
        end
      end
    end

    // engines
    for (int engine = 0; engine < ENGINES; engine++) begin
      int open = oldest_open_slot(engine);
      for (slot = 2 * engine; slot < 2 * engine + 2; slot++) begin
        case (slot_state[slot])
          LOADING: begin
            if (slot_timer[slot] > 0) slot_timer[slot]--;
            else slot_state[slot] = LOADED;
          end
          RUNNING: begin
            if (cycle >= warmup && cycle < cycles) run_cycles[job_queue[slot_job[slot]]]++;
            if (slot_timer[slot] > 0) begin
              slot_timer[slot]--;
            end else begin
              slot_state[slot] = DONE;
              slot_timer[slot] = $urandom_range(0, 40);
            end
          end
          DONE: begin
            if (slot_timer[slot] > 0) begin
              slot_timer[slot]--;
            end else begin
              slot_state[slot] = EMPTY;
              id = slot_job[slot];
              end_reports.push_back('{{job_queue[id][2:0], job_entry[id][3:0]},
                                    slot_run_cycles[slot], id});
            end
          end
          default: ;
        endcase
      end
      if (open >= 0 && slot_state[open] == LOADED) begin
        id = slot_job[open];
        if (job_early_end[id]) begin
          // a failed load ends without decoding and uses no engine cycles
          slot_state[open] = DONE;
          slot_timer[open] = 2;
          slot_run_cycles[open] = 0;
          early_ends++;
        end else begin
          slot_state[open] = RUNNING;
          slot_run_cycles[open] = decode_cycles(id);
          // an abort or a bus error may stop the decode part-way
          if (mode == "mixed" && !has_results(job_status[id])) begin
            slot_run_cycles[open] = $urandom_range(1, slot_run_cycles[open]);
          end
          if (mode == "error_decode" && job_queue[id] == 0) begin
            slot_run_cycles[open] += slot_run_cycles[open] / 4;
          end
          slot_timer[open] = slot_run_cycles[open] - 1;
          engine_preempts[engine] = 0;
        end
      end
    end

    // idle slots while work waits
    free_slots = 0;
    for (slot = 0; slot < SLOTS; slot++) if (slot_state[slot] == EMPTY) free_slots++;
    for (int index = 0; index < expected_commands.size(); index++) begin
      if (!expected_commands[index].cancel) free_slots--;
    end
    eligible = 0;
    for (int queue = 0; queue < QUEUES; queue++) begin
      bit resource_free;
      id = head_id(queue);
      if (id < 0) continue;
      if (job_op[id] == TF_OP_ENCODE) begin
        resource_free = unit_state[0] == UNIT_IDLE && expected_unit[0].size() == 0;
      end else if (job_op[id] == TF_OP_DEMAP) begin
        resource_free = unit_state[1] == UNIT_IDLE && expected_unit[1].size() == 0;
      end else begin
        resource_free = free_slots > 0;
      end
      if (resource_free && inflight[queue] < cap[queue] && expected_returns.size() == 0) begin
        eligible++;
      end
    end
    if (head_withdrawn) begin
      idle_count = 0;
    end else if (eligible > 0 && pops == 0 && !(cmd_valid && !cmd_ready)) begin
      idle_count++;
      if (idle_count > idle_max) idle_max = idle_count;
      if (idle_count >= IDLE_LIMIT) begin
        fail($sformatf("free resource idle for %0d cycles while a queue is eligible", idle_count));
        idle_count = 0;
      end
    end else if (pops != 0 || eligible == 0) begin
      idle_count = 0;
    end

    // A queue reset takes the fetched jobs of queue 0 away, and the queue
    // posts again some cycles later. The heads of the next cycle show it.
    head_withdrawn = 0;
    if (mode == "withdraw" && generating) begin
      if (withdraw_pause > 0) begin
        withdraw_pause--;
      end else if (head_id(0) >= 0 && $urandom_range(0, 39) == 0) begin
        foreach (fifo[0][index]) begin
          job_withdrawn[fifo[0][index]] = 1;
          entry_used[0][job_entry[fifo[0][index]]] = 0;
        end
        fifo[0].delete();
        first_sequence_seen[0] = next_sequence[0] - 1;
        if (return_slot[0] >= 0) begin
          job_withdrawn[return_slot[0]] = 1;
          entry_used[0][job_entry[return_slot[0]]] = 0;
          return_slot[0] = -1;
        end
        head_withdrawn = 1;
        withdrawals++;
        withdraw_pause = $urandom_range(20, 200);
      end
    end

    // fetches and posts
    for (int queue = 0; queue < QUEUES; queue++) begin
      if (!generating || !active[queue]) continue;
      if (queue == 0 && withdraw_pause > 0) continue;
      if (post_limit[queue] >= 0 && posted[queue] >= post_limit[queue]) continue;
      if (backlogged[queue]) begin
        if (fifo[queue].size() < 4 && $urandom_range(0, 3) != 0) new_job(queue);
      end else begin
        // one job at a time, posted some cycles after the last one ended
        if (fifo[queue].size() == 0 && return_slot[queue] < 0 && inflight[queue] == 0) begin
          if (post_gap[queue] > 0) begin
            post_gap[queue]--;
          end else begin
            new_job(queue);
            post_gap[queue] = $urandom_range(0, 20);
          end
        end
      end
    end

    // DUT inputs of the next cycle
    for (int queue = 0; queue < QUEUES; queue++) begin
      id = head_id(queue);
      qm_head_valid[queue] <= (id >= 0);
      qm_head_job[JW*queue+:JW] <= (id >= 0) ? job_word(id) : '0;
      return_slot_full[queue] <= (return_slot[queue] >= 0);
    end
    for (slot = 0; slot < SLOTS; slot++) begin
      eng_slot_busy[slot] <= slot_state[slot] != EMPTY;
      eng_slot_started[slot] <= slot_state[slot] == RUNNING || (slot_state[slot] == DONE &&
                                                                 slot_run_cycles[slot] != 0);
      cancel_allowed[slot] <= slot_state[slot] == LOADING || slot_state[slot] == LOADED;
    end
    enc_unit_busy <= unit_state[0] != UNIT_IDLE;
    dmp_unit_busy <= unit_state[1] != UNIT_IDLE;
    if (mode == "mixed") begin
      enc_job_ready <= unit_state[0] == UNIT_IDLE && $urandom_range(0, 3) != 0;
      dmp_job_ready <= unit_state[1] == UNIT_IDLE && $urandom_range(0, 3) != 0;
    end else begin
      enc_job_ready <= unit_state[0] == UNIT_IDLE;
      dmp_job_ready <= unit_state[1] == UNIT_IDLE;
    end
    if (mode == "mixed") begin
      cmd_ready <= $urandom_range(0, 4) != 0;
      end_ready <= $urandom_range(0, 3) != 0;
    end else begin
      cmd_ready <= 1'b1;
      end_ready <= 1'b1;
    end
    end_valid <= end_reports.size() > 0;
    if (end_reports.size() > 0) begin
      end_handle <= end_reports[0].handle[6:0];
      end_used_cycles <= end_reports[0].used;
    end
  endtask

  // Every charge against the job's own operation, K, E and caps
  task automatic check_charge();
    if (dut.charge_valid) begin
      int id = handle_job[dut.charge_handle];
      if (dut.charge_amount != expected_charge(id)) begin
        fail($sformatf(
             "job %0d (operation %0d) charged %0d, expected %0d",
             id,
             job_op[id],
             dut.charge_amount,
             expected_charge(
                 id
             )
             ));
      end
      if (dut.charge_charged != !latency[job_queue[id]]) begin
        fail($sformatf(
             "job %0d charged flag %0d in a queue of latency class %0d",
             id,
             dut.charge_charged,
             latency[job_queue[id]]
             ));
      end
      charges_checked++;
    end
  endtask

  // Corrections of charged jobs before the clamp. In the dr18 mode every job
  // runs to its cap, so none may reach the clamp.
  task automatic check_correction();
    if (dut.u_deficit.end_valid_s2) begin
      int difference = int'(dut.u_deficit.end_difference_s2);
      int magnitude = difference < 0 ? -difference : difference;
      if (expected_corrections.size() == 0) begin
        fail($sformatf(
             "correction %0d of queue %0d that no end expects",
             difference,
             dut.u_deficit.end_queue_s2
             ));
      end else begin
        correction_t expected = expected_corrections.pop_front();
        if (difference != expected.difference ||
            dut.u_deficit.end_queue_s2 != job_queue[expected.id][2:0]) begin
          fail($sformatf(
               "correction %0d of queue %0d, expected %0d of queue %0d for job %0d",
               difference,
               dut.u_deficit.end_queue_s2,
               expected.difference,
               job_queue[expected.id],
               expected.id
               ));
        end
      end
      corrections++;
      if (magnitude > correction_largest) correction_largest = magnitude;
      if (magnitude >= int'(qm_correction_clamp)) begin
        corrections_clamped++;
        if (mode == "dr18") begin
          fail($sformatf(
               "correction %0d of queue %0d reaches the clamp %0d",
               difference,
               dut.u_deficit.end_queue_s2,
               qm_correction_clamp
               ));
        end
      end
    end
  endtask

  // The invalidation comes the cycle after its dispatch
  task automatic check_invalidate();
    if (invalidate_expected) begin
      int id = invalidate_id;
      if (!sch_invalidate_valid || sch_invalidate_queue != job_queue[id][2:0] ||
          sch_invalidate_address != job_table_address[id][39:0] ||
          sch_invalidate_k != job_k[id][13:0]) begin
        fail($sformatf("table invalidation of job %0d missing or wrong", id));
      end
      invalidations++;
    end else if (sch_invalidate_valid) begin
      fail("table invalidation without a table job");
    end
    invalidate_expected = 0;
  endtask

  // Setup per mode

  initial begin
    int total_weight;
    int drain_limit;
    if (!$value$plusargs("mode=%s", mode)) mode = "fair";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    if (!$value$plusargs("warmup=%d", warmup)) warmup = 20000;
    void'($urandom(seed));

    // Cycle formula against the MAP runs of doc/map.rst at P = 23: K = 40 is
    // one window of 5 steps in a slot of 6, K = 1,024 two windows of 64,
    // K = 2,512 five windows of 32 with 29 steps in the last, K = 6,144 twelve
    // and K = 8,960 eighteen with 16 in the last.
    begin
      automatic int schedule_k[5] = '{40, 1024, 2512, 6144, 8960};
      automatic int schedule_map_cycles[5] = '{35, 215, 213, 439, 615};
      for (int index = 0; index < 5; index++) begin
        if (half_iteration_cycles(schedule_k[index]) != schedule_map_cycles[index] + 10) begin
          fail($sformatf(
               "half-iteration of K = %0d takes %0d cycles, expected %0d",
               schedule_k[index],
               half_iteration_cycles(
                   schedule_k[index]
               ),
               schedule_map_cycles[index] + 10
               ));
        end
      end
    end

    // the design's reset cost follows the cycle model
    if (TF_HALF_ITER_COST_RESET != HALF_ITER_COST) begin
      fail($sformatf(
           "HALF_ITER_COST resets to %0d, the cycle model gives %0d",
           TF_HALF_ITER_COST_RESET,
           HALF_ITER_COST
           ));
    end

    qm_drr_quantum = 16'd64;
    qm_half_iteration_cost = 8'(HALF_ITER_COST);
    qm_correction_clamp = 16'd4096;
    for (int queue = 0; queue < QUEUES; queue++) begin
      weight[queue] = 1 << (queue / 2);
      cap[queue] = 8;
      latency[queue] = 0;
      queue_iter[queue] = 4;
      return_slot[queue] = -1;
      next_sequence[queue] = 0;
      first_sequence_seen[queue] = -1;
      entry_used[queue] = '0;
      inflight[queue] = 0;
      backlogged[queue] = 1;
      post_gap[queue] = 0;
      unit_percent[queue] = 0;
      run_cycles[queue] = 0;
      active[queue] = 1;
      post_limit[queue] = -1;
      posted[queue] = 0;
      fixed_k[queue] = 0;
    end
    if (!$value$plusargs("op=%d", fixed_op)) fixed_op = TF_OP_ENCODE;
    if (mode == "dr16") begin
      backlogged[0] = 0;
    end
    if (mode == "dr18") begin
      // K = 1,024 at cap 15 on even queues, K = 6,144 at cap 6 on odd ones
      for (int queue = 0; queue < QUEUES; queue++) queue_iter[queue] = (queue % 2 == 0) ? 15 : 6;
    end
    if (mode == "mixed") begin
      for (int queue = 0; queue < QUEUES; queue++) begin
        cap[queue] = $urandom_range(1, 8);
        queue_iter[queue] = $urandom_range(1, 15);
      end
      latency[6] = 1;
      latency[7] = 1;
      backlogged[3] = 0;
      for (int queue = 0; queue < QUEUES; queue++) unit_percent[queue] = 25;
      unit_percent[5] = 60;
      unit_percent[7] = 40;
    end
    // Queue 0 of weight 1 beside queues of weights 2 and 4, which never
    // reach their caps of 8. Every job of queue 0 holds its engine or unit a
    // quarter longer than its charge and then ends without results. Its
    // engine or unit time must still follow its weight.
    if (mode == "error_decode" || mode == "error_unit") begin
      for (int queue = 3; queue < QUEUES; queue++) active[queue] = 0;
      for (int queue = 0; queue < 3; queue++) begin
        weight[queue] = 1 << queue;
        // K = 2,048 at one iteration is charged its cycles, 386
        fixed_k[queue] = 2048;
        queue_iter[queue] = 1;
      end
    end
    // two jobs of K = 40 at one iteration on queues 0 and 1
    if (mode == "zero_weight" || mode == "zero_quantum") begin
      for (int queue = 2; queue < QUEUES; queue++) active[queue] = 0;
      weight[0] = (mode == "zero_weight") ? 0 : 1;
      weight[1] = (mode == "zero_weight") ? 1 : 8;
      for (int queue = 0; queue < 2; queue++) begin
        post_limit[queue] = 2;
        fixed_k[queue] = 40;
        queue_iter[queue] = 1;
      end
      if (mode == "zero_quantum") qm_drr_quantum = 16'd0;
    end
    // sch_fair with weight 0 on queue 0 and a quantum of 0, which act as 1
    // Queue 0 backlogged with short jobs and withdrawn now and then, queue 1
    // posting one job at a time, so that its head comes into view at any
    // point of a refill for queue 0
    if (mode == "withdraw") begin
      for (int queue = 2; queue < QUEUES; queue++) active[queue] = 0;
      backlogged[1] = 0;
      for (int queue = 0; queue < 2; queue++) begin
        weight[queue] = 1;
        fixed_k[queue] = 8 * $urandom_range(17, 36);
        queue_iter[queue] = 1;
      end
    end
    if (mode == "zero_share") begin
      weight[0] = 0;
      qm_drr_quantum = 16'd0;
    end
    for (int queue = 0; queue < QUEUES; queue++) begin
      qm_weight[8*queue+:8] = weight[queue][7:0];
      // cap 1 is also given as 0, which must act as 1
      qm_inflight_cap[4*queue+:4] = (cap[queue] == 1 && queue % 2 == 0) ? 4'd0 : cap[queue][3:0];
      qm_latency_class[queue] = latency[queue];
    end

    qm_head_valid = '0;
    qm_head_job = '0;
    eng_slot_busy = '0;
    eng_slot_started = '0;
    cancel_allowed = '0;
    cmd_ready = 0;
    return_slot_full = '0;
    end_valid = 0;
    end_ready = 0;
    end_handle = '0;
    end_used_cycles = '0;
    enc_job_ready = 0;
    dmp_job_ready = 0;
    enc_unit_busy = 0;
    dmp_unit_busy = 0;

    for (int unit = 0; unit < 2; unit++) unit_state[unit] = UNIT_IDLE;
    for (int slot = 0; slot < SLOTS; slot++) slot_state[slot] = EMPTY;
    for (int engine = 0; engine < ENGINES; engine++) engine_preempts[engine] = 0;

    // The charge rule against the cycle formula for every K, interleaver and
    // cap, with the reset cost. A job that runs to its cap must stay inside
    // the clamp, and the largest such correction is 1,335 cycles (a paced
    // job of K = 1,000 at cap 15, doc/scheduler.rst).
    if (mode == "dr18") begin
      automatic int cap_correction_largest = 0;
      for (int k = TF_K_MIN; k <= TF_K_MAX; k += 8) begin
        for (int table_mode = 0; table_mode < 2; table_mode++) begin
          for (int iterations = 1; iterations <= 15; iterations++) begin
            int difference;
            difference = decode_charge(k, table_mode, iterations, HALF_ITER_COST) -
                cap_cycles(k, table_mode, iterations);
            if (difference > cap_correction_largest) cap_correction_largest = difference;
            if (-difference > cap_correction_largest) cap_correction_largest = -difference;
            if (difference >= 4096 || difference <= -4096) begin
              fail($sformatf(
                   "K = %0d (table %0d) at cap %0d is charged %0d cycles off",
                   k,
                   table_mode,
                   iterations,
                   difference
                   ));
            end
          end
        end
      end
      $display("largest correction of a job at its cap: %0d cycles", cap_correction_largest);
      if (cap_correction_largest != 1335) begin
        fail($sformatf(
             "largest correction at the cap is %0d cycles, 1,335 derived", cap_correction_largest));
      end
    end

    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1;

    // traffic, then a drain of everything dispatched
    drain_limit = cycles + 200000;
    while (cycle < drain_limit) begin
      @(posedge clk);
      check_invalidate();
      check_charge();
      check_correction();
      step();
      cycle++;
      if (cycle == cycles) generating = 0;
      if (cycle > cycles && end_reports.size() == 0 && expected_commands.size() == 0 &&
          expected_returns.size() == 0) begin
        automatic bit busy = 0;
        for (int slot = 0; slot < SLOTS; slot++) if (slot_state[slot] != EMPTY) busy = 1;
        for (int unit = 0; unit < 2; unit++) begin
          if (unit_state[unit] != UNIT_IDLE || expected_unit[unit].size() != 0) busy = 1;
        end
        for (int queue = 0; queue < QUEUES; queue++) if (head_id(queue) >= 0) busy = 1;
        if (!busy) break;
      end
    end

    if (cycle >= drain_limit) fail("drain did not finish (cycle watchdog)");

    // the last correction is formed two cycles after its end report
    repeat (3) begin
      @(posedge clk);
      check_correction();
    end

    // every job that reached a head was dispatched and ended once
    for (int id = 0; id < job_count; id++) begin
      if (job_withdrawn[id]) begin
        if (job_dispatches[id] != 0 || job_ends[id] != 0) begin
          fail($sformatf("withdrawn job %0d dispatched %0d times, ended %0d", id,
                         job_dispatches[id], job_ends[id]));
        end
      end else if (job_dispatches[id] != job_preempts[id] + 1 || job_ends[id] != 1) begin
        fail($sformatf(
             "job %0d dispatched %0d times, preempted %0d, ended %0d",
             id,
             job_dispatches[id],
             job_preempts[id],
             job_ends[id]
             ));
      end
    end

    // shares of engine cycles over the backlogged interval
    total_weight = 0;
    share_cycles_total = 0;
    for (int queue = 0; queue < QUEUES; queue++) begin
      if (!active[queue]) continue;
      total_weight += share_weight(queue);
      share_cycles_total += run_cycles[queue];
    end
    if (mode == "fair" || mode == "dr16" || mode == "dr18" || mode == "error_decode" ||
        mode == "error_unit" || mode == "zero_share") begin
      automatic real worst = 0.0;
      for (int queue = 0; queue < QUEUES; queue++) begin
        automatic real share = real'(run_cycles[queue]) / real'(share_cycles_total);
        automatic real target = real'(share_weight(queue)) / real'(total_weight);
        automatic real deviation = (share - target) / target;
        if (!active[queue]) continue;
        $display("queue %0d weight %0d share %.4f target %.4f deviation %.2f%%", queue,
                 weight[queue], share, target, 100.0 * deviation);
        if (mode != "dr16") begin
          if (deviation < 0) deviation = -deviation;
          if (deviation > worst) worst = deviation;
        end else if (queue == 0) begin
          // the queue that posts one job at a time gets no more than its share
          if (deviation > 0.05)
            fail($sformatf("queue 0 took %.2f%% over its share", 100.0 * deviation));
        end
      end
      if (mode != "dr16") begin
        $display("largest share deviation %.2f%%", 100.0 * worst);
        if (worst > 0.05) fail($sformatf("share deviation %.2f%% above 5%%", 100.0 * worst));
      end
    end

    $display("jobs %0d dispatches %0d ends %0d preemptions %0d early ends %0d invalidations %0d",
             job_count, dispatch_total, end_total, preemptions, early_ends, invalidations);
    $display("unit dispatches %0d charges checked %0d", unit_dispatches, charges_checked);
    $display("corrections %0d largest %0d at the clamp %0d", corrections, correction_largest,
             corrections_clamped);
    if (mode == "dr18" && (corrections == 0 || corrections != end_total)) begin
      fail($sformatf("%0d corrections for %0d ends", corrections, end_total));
    end
    if (expected_corrections.size() != 0) begin
      fail($sformatf("%0d corrections expected and not made", expected_corrections.size()));
    end

    if (charges_checked == 0) fail("no charge was checked");
    if (mode == "withdraw") begin
      $display("withdrawals %0d", withdrawals);
      if (withdrawals == 0) fail("no head was withdrawn");
    end
    if (mode == "mixed" && unit_dispatches == 0) fail("no encode or demap job was dispatched");
    $display("longest wait of a free slot with eligible work: %0d cycles", idle_max);
    if (errors == 0) begin
      $display("PASS tf_sch %s seed %0d", mode, seed);
    end else begin
      $display("FAIL tf_sch %s seed %0d: %0d errors", mode, seed, errors);
    end
    $finish;
  end

endmodule
