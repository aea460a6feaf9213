// Where the engines wait for their next job, logged with +load_trace
module tf_tb_load_mon #(
    parameter ENGINES = 4
) (
    input clk,
    input rst_n
);

  import tf_tb_pkg::*;

  // engine states of one cycle
  typedef enum byte {
    DECODE,
    RELEASE_WAIT,
    SPECULATIVE,
    TAIL,
    START,
    FILL_QUEUED,
    FILL,
    DRAIN,
    TABLE,
    NO_JOB
  } state_t;

  localparam int STATES = 10;

  function automatic string state_name(int state);
    case (state)
      DECODE: return "decode";
      RELEASE_WAIT: return "release wait";
      SPECULATIVE: return "speculative";
      TAIL: return "tail";
      START: return "start";
      FILL_QUEUED: return "fill queued";
      FILL: return "fill";
      DRAIN: return "drain";
      TABLE: return "table";
      default: return "no job";
    endcase
  endfunction

  // read channel beats of one cycle
  localparam byte BEAT_NONE = 0;
  localparam byte BEAT_LOAD = 1;
  localparam byte BEAT_TABLE = 2;
  localparam byte BEAT_OTHER = 3;

  // load path burst at the AR grant: none waiting, held for buffer room,
  // eligible but not issued, issued
  localparam byte BURST_NONE = 0;
  localparam byte BURST_ROOM = 1;
  localparam byte BURST_BLOCKED = 2;
  localparam byte BURST_ISSUED = 3;

  typedef struct {
    int engine;
    int slot;
    longint dispatched;
    longint fill_start;
    longint fill_end;
    longint load_end;
    longint table_issue;
    longint table_ready;
    longint started;
    longint ended;
    longint freed;
    longint waits[STATES];
    longint both_pending;
  } job_t;

  bit enabled;
  longint first_cycle;
  job_t jobs[$];

  // per-cycle logs from first_cycle on
  byte engine_state[ENGINES][$];
  int engine_job[ENGINES][$];
  byte beat_log[$];
  byte burst_log[$];
  bit both_log[ENGINES][$];

  // job in each slot, and the engine's job that runs or runs next
  int slot_record[ENGINES][2];
  int fill_record;
  bit fill_busy_seen;

  initial begin
    enabled = $test$plusargs("load_trace");
    first_cycle = -1;
  end

  // Engine signals

  logic [2:0] seq_state[ENGINES];
  logic seq_slot[ENGINES];
  logic [1:0] slot_wait[ENGINES];
  logic [1:0] slot_loaded[ENGINES];
  logic [1:0] slot_table_mode[ENGINES];
  logic [1:0] table_known[ENGINES];
  logic end_take[ENGINES];
  logic release_wait[ENGINES];
  logic job_take[ENGINES];
  logic job_slot;
  logic table_issue[ENGINES];
  logic table_issue_slot[ENGINES];
  logic table_ready[ENGINES];
  logic load_end[ENGINES];
  logic load_end_slot;
  logic seq_ready[ENGINES];

  genvar engine_index;
  generate
    for (engine_index = 0; engine_index < ENGINES; engine_index++) begin : g_engine
      assign seq_state[engine_index] = tf_tb_top.u_dut.g_engine[engine_index].u_eng.seq_state;
      assign seq_slot[engine_index] = tf_tb_top.u_dut.g_engine[engine_index].u_eng.seq_slot;
      assign slot_wait[engine_index] = tf_tb_top.u_dut.g_engine[engine_index].u_eng.slot_wait;
      assign slot_loaded[engine_index] = tf_tb_top.u_dut.g_engine[engine_index].u_eng.slot_loaded;
      assign slot_table_mode[engine_index] =
          tf_tb_top.u_dut.g_engine[engine_index].u_eng.slot_table_mode;
      assign table_known[engine_index] =
          tf_tb_top.u_dut.g_engine[engine_index].u_eng.eng_table_known;
      assign end_take[engine_index] =
          tf_tb_top.u_dut.g_engine[engine_index].u_eng.itc_end_valid &&
          tf_tb_top.u_dut.g_engine[engine_index].u_eng.itc_end_ready;
      assign release_wait[engine_index] =
          tf_tb_top.u_dut.g_engine[engine_index].u_eng.res_release_wait;
      assign job_take[engine_index] = tf_tb_top.u_dut.top_job_valid[engine_index] &&
          tf_tb_top.u_dut.top_job_ready[engine_index];
      assign table_issue[engine_index] =
          tf_tb_top.u_dut.g_engine[engine_index].u_eng.table_load_valid;
      assign table_issue_slot[engine_index] =
          tf_tb_top.u_dut.g_engine[engine_index].u_eng.table_load_slot;
      assign table_ready[engine_index] =
          tf_tb_top.u_dut.g_engine[engine_index].u_eng.ilv_table_ready;
      assign load_end[engine_index] = tf_tb_top.u_dut.top_load_end_valid[engine_index];
      assign seq_ready[engine_index] = tf_tb_top.u_dut.g_engine[engine_index].u_eng.u_jobs.seq_ready;
    end
  endgenerate

  assign job_slot = tf_tb_top.u_dut.top_job_slot;
  assign load_end_slot = tf_tb_top.u_dut.top_load_end_slot;

  wire fill_take = tf_tb_top.u_dut.top_cmd_valid && tf_tb_top.u_dut.top_cmd_ready &&
      !tf_tb_top.u_dut.top_cmd_cancel;
  wire fill_idle = tf_tb_top.u_dut.u_rr.job_idle;

  wire load_burst_valid = tf_tb_top.u_dut.u_dma.u_read.read_burst_valid[TF_DMA_CLIENT_LOAD];
  wire load_burst_eligible =
      tf_tb_top.u_dut.u_dma.u_read.read_burst_eligible[TF_DMA_CLIENT_LOAD];
  wire load_burst_issued = tf_tb_top.u_dut.u_dma.u_read.read_issue &&
      tf_tb_top.u_dut.u_dma.u_read.read_grant[TF_DMA_CLIENT_LOAD];

  function automatic int new_job(int engine, int slot, longint now);
    job_t job;
    job.engine = engine;
    job.slot = slot;
    job.dispatched = now;
    job.fill_start = -1;
    job.fill_end = -1;
    job.load_end = -1;
    job.table_issue = -1;
    job.table_ready = -1;
    job.started = -1;
    job.ended = -1;
    job.freed = -1;
    foreach (job.waits[state]) job.waits[state] = 0;
    job.both_pending = 0;
    jobs.push_back(job);
    return jobs.size() - 1;
  endfunction

  // The job that an engine runs, or the waiting job it runs next
  function automatic int engine_target(int engine);
    int slot;
    if (seq_state[engine] != 0) return slot_record[engine][seq_slot[engine]];
    slot = int'(seq_slot[engine]);
    if (!slot_wait[engine][slot] && slot_wait[engine][1-slot]) slot = 1 - slot;
    if (!slot_wait[engine][slot]) return -1;
    return slot_record[engine][slot];
  endfunction

  bit ended_run[ENGINES];
  int running_record[ENGINES];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (slot_record[engine, slot]) slot_record[engine][slot] = -1;
      foreach (ended_run[engine]) ended_run[engine] = 0;
      foreach (running_record[engine]) running_record[engine] = -1;
      fill_record = -1;
      fill_busy_seen = 0;
    end else if (enabled) begin
      longint now;
      now = tf_tb_top.cycle;
      if (first_cycle < 0) first_cycle = now;

      // states of this cycle
      for (int engine = 0; engine < ENGINES; engine++) begin
        state_t state;
        int target;
        bit both;
        if (seq_state[engine] == 0 && ended_run[engine]) begin
          if (running_record[engine] >= 0) jobs[running_record[engine]].freed = now;
          ended_run[engine] = 0;
        end
        target = engine_target(engine);
        both   = 0;
        if (seq_state[engine] == 5) begin
          if (ended_run[engine]) state = SPECULATIVE;
          else if (release_wait[engine]) state = RELEASE_WAIT;
          else state = DECODE;
        end else if (seq_state[engine] != 0) begin
          state = TAIL;
        end else if (target < 0) begin
          state = NO_JOB;
        end else begin
          int slot;
          bit table_pending;
          slot = jobs[target].slot;
          table_pending = slot_table_mode[engine][slot] && !table_known[engine][slot];
          if (!slot_loaded[engine][slot]) begin
            both = table_pending;
            if (jobs[target].fill_start < 0) state = FILL_QUEUED;
            else if (jobs[target].fill_end < 0) state = FILL;
            else state = DRAIN;
          end else if (table_pending) begin
            state = TABLE;
          end else begin
            state = START;
          end
        end
        engine_state[engine].push_back(byte'(state));
        engine_job[engine].push_back(target);
        both_log[engine].push_back(both);
      end

      if (tf_tb_top.axi_rvalid && tf_tb_top.axi_rready) begin
        if (tf_tb_top.axi_rid == TF_DMA_CLIENT_LOAD) beat_log.push_back(BEAT_LOAD);
        else if (tf_tb_top.axi_rid >= TF_DMA_CLIENT_TABLE0 &&
                 tf_tb_top.axi_rid < TF_DMA_CLIENT_TABLE0 + ENGINES)
          beat_log.push_back(BEAT_TABLE);
        else beat_log.push_back(BEAT_OTHER);
      end else begin
        beat_log.push_back(BEAT_NONE);
      end
      if (load_burst_issued) burst_log.push_back(BURST_ISSUED);
      else if (load_burst_eligible) burst_log.push_back(BURST_BLOCKED);
      else if (load_burst_valid) burst_log.push_back(BURST_ROOM);
      else burst_log.push_back(BURST_NONE);

      // events of this cycle, seen at the next state
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (job_take[engine])
          slot_record[engine][job_slot] = new_job(engine, int'(job_slot), now);
        if (table_issue[engine] && slot_record[engine][table_issue_slot[engine]] >= 0)
          jobs[slot_record[engine][table_issue_slot[engine]]].table_issue = now;
        if (table_ready[engine] && slot_record[engine][table_issue_slot[engine]] >= 0)
          jobs[slot_record[engine][table_issue_slot[engine]]].table_ready = now;
        if (load_end[engine] && slot_record[engine][load_end_slot] >= 0)
          jobs[slot_record[engine][load_end_slot]].load_end = now;
        if (seq_state[engine] == 0 && seq_ready[engine]) begin
          running_record[engine] = slot_record[engine][seq_slot[engine]];
          if (running_record[engine] >= 0) jobs[running_record[engine]].started = now;
        end
        if (end_take[engine]) begin
          if (running_record[engine] >= 0) jobs[running_record[engine]].ended = now;
          ended_run[engine] = 1;
        end
      end
      if (fill_record >= 0 && !fill_idle) fill_busy_seen = 1;
      if (fill_record >= 0 && fill_busy_seen && fill_idle) begin
        jobs[fill_record].fill_end = now;
        fill_record = -1;
      end
      if (fill_take) begin
        int record;
        record = slot_record[tf_tb_top.u_dut.top_cmd_engine][tf_tb_top.u_dut.top_cmd_slot];
        if (record >= 0) jobs[record].fill_start = now;
        fill_record = record;
        fill_busy_seen = 0;
      end
    end
  end

  function automatic real points(longint cycles, longint span);
    return 100.0 * real'(cycles) / (real'(ENGINES) * real'(span));
  endfunction

  // Tallies over the cycles from..to of the test's utilization span
  function automatic void report(longint from, longint to);
    longint span;
    longint total[STATES];
    longint per_engine[ENGINES][STATES];
    longint both_total;
    longint beats[4];
    longint bursts[4];
    int first;
    int last;
    if (!enabled || first_cycle < 0) return;
    span  = to - from;
    first = int'(from - first_cycle);
    last  = int'(to - first_cycle);
    if (first < 0) first = 0;
    if (last > beat_log.size()) last = beat_log.size();
    foreach (total[state]) total[state] = 0;
    foreach (per_engine[engine, state]) per_engine[engine][state] = 0;
    foreach (beats[kind]) beats[kind] = 0;
    foreach (bursts[kind]) bursts[kind] = 0;
    both_total = 0;

    for (int index = first; index < last; index++) begin
      beats[beat_log[index]]++;
      bursts[burst_log[index]]++;
      for (int engine = 0; engine < ENGINES; engine++) begin
        int state = int'(engine_state[engine][index]);
        int target = engine_job[engine][index];
        per_engine[engine][state]++;
        total[state]++;
        if (both_log[engine][index]) both_total++;
        if (target >= 0) begin
          jobs[target].waits[state]++;
          if (both_log[engine][index]) jobs[target].both_pending++;
        end
      end
    end

    $display("load trace: span %0d cycles from %0d", span, from);
    for (int state = 0; state < STATES; state++) begin
      if (state == START) continue;
      $display("load trace: %s %6.2f points, per engine %0d, %0d, %0d, %0d",
               state_name(state), points(total[state], span), per_engine[0][state],
               per_engine[1][state], per_engine[2][state], per_engine[3][state]);
    end
    $display("load trace: start          %6.2f points", points(total[START], span));
    $display("load trace: fill waits with the table also pending %6.2f points",
             points(both_total, span));
    $display(
        "load trace: read beats load %0d, table %0d, other %0d, none %0d (%.1f%% of cycles with a beat)",
        beats[BEAT_LOAD], beats[BEAT_TABLE], beats[BEAT_OTHER], beats[BEAT_NONE],
        100.0 * real'(span - beats[BEAT_NONE]) / real'(span));
    $display("load trace: load path bursts issued %0d, blocked at the grant %0d, held for room %0d, none %0d cycles",
             bursts[BURST_ISSUED], bursts[BURST_BLOCKED], bursts[BURST_ROOM], bursts[BURST_NONE]);

    $display(
        "load trace: job engine slot dispatched fill_start fill_end load_end table_issue table_ready started ended freed | fill_beats table_beats_in_fill idle_in_fill | waits queued fill drain table both tail no_job release spec");
    foreach (jobs[job]) begin
      longint fill_beats = 0;
      longint table_beats = 0;
      longint idle_beats = 0;
      if (jobs[job].fill_start >= first_cycle && jobs[job].fill_end > jobs[job].fill_start) begin
        for (longint c = jobs[job].fill_start; c < jobs[job].fill_end; c++) begin
          int index = int'(c - first_cycle);
          if (index >= beat_log.size()) break;
          if (beat_log[index] == BEAT_LOAD) fill_beats++;
          else if (beat_log[index] == BEAT_TABLE) table_beats++;
          else if (beat_log[index] == BEAT_NONE) idle_beats++;
        end
      end
      $display(
          "load trace: %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d | %0d %0d %0d | %0d %0d %0d %0d %0d %0d %0d %0d %0d",
          job, jobs[job].engine, jobs[job].slot, jobs[job].dispatched, jobs[job].fill_start,
          jobs[job].fill_end, jobs[job].load_end, jobs[job].table_issue, jobs[job].table_ready,
          jobs[job].started, jobs[job].ended, jobs[job].freed, fill_beats, table_beats, idle_beats,
          jobs[job].waits[FILL_QUEUED], jobs[job].waits[FILL], jobs[job].waits[DRAIN],
          jobs[job].waits[TABLE], jobs[job].both_pending, jobs[job].waits[TAIL] +
          jobs[job].waits[START], jobs[job].waits[NO_JOB], jobs[job].waits[RELEASE_WAIT],
          jobs[job].waits[SPECULATIVE]);
    end
  endfunction

endmodule
