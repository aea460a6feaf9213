// Corner cases of the requirements, resets and design-review cases of the whole block
module tf_tb_corner (
    input       clk,
    input       rst_n,
    input [7:0] irq
);

  import tf_tb_pkg::*;

  localparam logic [1:0] OKAY = TF_AXI_RESP_OKAY;
  localparam logic [1:0] SLVERR = TF_AXI_RESP_SLVERR;
  localparam real CLOCK_MHZ = 384.0;

  // Cycles from an accepted reset write until no new table burst of the queue may start
  localparam int ABORT_SLACK = 4;

  // Cycles from the CTRL soft reset write until no descriptor fetch may start
  localparam int FETCH_SLACK = 16;

  // Cycles from an accepted queue reset write until no new read or write request of
  // the queue may show on the bus. The specification says "a few cycles" and gives
  // no figure, so we take 16.
  localparam int REQUEST_SLACK = 16;

  // Cycles from a queue reset write until reset busy must have cleared, when the
  // queue's jobs are being fetched or loaded, and until a sweep gives up on it
  localparam int RESET_BOUND = 500;
  localparam int RESET_GIVE_UP = 5000;

  // Cycles a soft reset may take from its CTRL write until STATUS busy reads 0
  localparam int SOFT_RESET_LIMIT = 20000;

  // Round keys of the STATUS read offered in the first cycle after the unit
  // reset and of the stream of STATUS reads across it
  localparam int AT_RELEASE = 100;
  localparam int READ_TRAIN = 101;

  // Soft resets with a read stream per kind of block, one per lag
  localparam int TRAIN_ROUNDS = 3;

  // Job flags, as written by gen_jobs.py
  localparam int FLAG_ABORT_OK = 'h1;
  localparam int FLAG_RESET_DECODE = 'h20;
  localparam int FLAG_BEFORE_RST = 'h80;

  longint cycle;
  assign cycle = tf_tb_top.cycle;

  // Ready and valid outputs of the DUT stay low in reset and two cycles after it.
  // Registers start random and a reset net that was already low at time zero
  // resets its flops only at the first edge, so that edge is not checked.
  int quiet_left;
  longint quiet_errors;
  bit first_edge_seen = 1'b0;

  always @(posedge clk) begin
    logic [9:0] outputs;
    outputs = {
      tf_tb_top.axil_awready,
      tf_tb_top.axil_wready,
      tf_tb_top.axil_bvalid,
      tf_tb_top.axil_arready,
      tf_tb_top.axil_rvalid,
      tf_tb_top.axi_awvalid,
      tf_tb_top.axi_wvalid,
      tf_tb_top.axi_bready,
      tf_tb_top.axi_arvalid,
      tf_tb_top.axi_rready
    };
    if (first_edge_seen && (!rst_n || quiet_left > 0)) begin
      if (outputs != 0) begin
        quiet_errors++;
        if (quiet_errors <= 4)
          fail($sformatf("ready or valid output 0x%03h high %s", outputs,
                         !rst_n ? "while rst_n is low" : "within two cycles of the release"));
      end
    end
    first_edge_seen <= 1'b1;
    if (!rst_n) quiet_left <= 2;
    else if (quiet_left > 0) quiet_left <= quiet_left - 1;
  end

  // Register writes on the AXI4-Lite bus
  // AW and W can be taken in different cycles. The write is complete in the
  // cycle that takes the second of them, and every monitor below samples the
  // same lite_write fields at that edge.
  logic [15:0] snoop_addr;
  logic [31:0] snoop_data;
  logic [ 3:0] snoop_strb;
  bit snoop_have_addr;
  bit snoop_have_data;
  wire aw_taken = tf_tb_top.axil_awvalid && tf_tb_top.axil_awready;
  wire w_taken = tf_tb_top.axil_wvalid && tf_tb_top.axil_wready;
  wire lite_write = (aw_taken || snoop_have_addr) && (w_taken || snoop_have_data);
  wire [15:0] lite_write_addr = aw_taken ? tf_tb_top.axil_awaddr : snoop_addr;
  wire [31:0] lite_write_data = w_taken ? tf_tb_top.axil_wdata : snoop_data;
  wire [3:0] lite_write_strb = w_taken ? tf_tb_top.axil_wstrb : snoop_strb;

  always @(posedge clk) begin
    if (!rst_n) begin
      snoop_have_addr <= 0;
      snoop_have_data <= 0;
    end else begin
      if (aw_taken) snoop_addr <= tf_tb_top.axil_awaddr;
      if (w_taken) begin
        snoop_data <= tf_tb_top.axil_wdata;
        snoop_strb <= tf_tb_top.axil_wstrb;
      end
      snoop_have_addr <= (aw_taken || snoop_have_addr) && !lite_write;
      snoop_have_data <= (w_taken || snoop_have_data) && !lite_write;
    end
  end

  // Queue resets, soft resets, enables and doorbells
  longint abort_at[8];
  bit abort_open[8];
  longint reset_writes[8];
  longint first_doorbell = -1;
  longint last_doorbell[8];
  longint late_table_bursts;

  function automatic void register_written(logic [15:0] addr, logic [31:0] data,
                                           logic [3:0] strb);
    int page;
    logic [11:0] offset;
    page   = int'(addr[15:12]);
    offset = addr[11:0];
    if (page == 0 && offset == TF_REG_CTRL && strb[0] && data[0]) begin
      for (int q = 0; q < 8; q++) begin
        abort_at[q]   = cycle;
        abort_open[q] = 1;
      end
    end
    if (page >= 1 && page <= 8) begin
      int q = page - 1;
      if (offset == TF_TQ_CTRL && strb[0] && data[TF_QCTRL_RESET_BIT]) begin
        abort_at[q]   = cycle;
        abort_open[q] = 1;
        reset_writes[q]++;
      end else if (offset == TF_TQ_CTRL && strb[0] && data[TF_QCTRL_ENABLE_BIT]) begin
        abort_open[q] = 0;
      end
      if (offset == TF_TQ_DESC_TAIL) begin
        if (first_doorbell < 0) first_doorbell = cycle;
        last_doorbell[q] = cycle;
      end
    end
  endfunction

  // Read bursts of the load path, the starts of table loads and every write response
  typedef struct {
    longint at;
    int queue;
    int id;
    logic [39:0] addr;
    int beats;
  } read_t;
  read_t load_log[$];
  read_t table_log[$];
  read_t fetch_log[$];
  read_t write_log[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < 8; q++) abort_open[q] = 0;
    end else begin
      if (lite_write) register_written(lite_write_addr, lite_write_data, lite_write_strb);

      if (tf_tb_top.axi_awvalid && tf_tb_top.axi_awready) begin
        read_t w;
        w.at = cycle;
        w.queue = int'(tf_tb_top.axi_awuser);
        w.id = int'(tf_tb_top.axi_awid);
        w.addr = tf_tb_top.axi_awaddr;
        w.beats = int'(tf_tb_top.axi_awlen) + 1;
        write_log.push_back(w);
      end

      if (tf_tb_top.axi_arvalid && tf_tb_top.axi_arready) begin
        read_t r;
        r.at = cycle;
        r.queue = int'(tf_tb_top.axi_aruser);
        r.id = int'(tf_tb_top.axi_arid);
        r.addr = tf_tb_top.axi_araddr;
        r.beats = int'(tf_tb_top.axi_arlen) + 1;
        if (r.id == int'(TF_DMA_CLIENT_LOAD)) load_log.push_back(r);
        if (r.id == int'(TF_DMA_CLIENT_QM) && r.addr != 0) fetch_log.push_back(r);
        if (r.id >= int'(TF_DMA_CLIENT_TABLE0) && r.id < int'(TF_DMA_CLIENT_TABLE0) + 4) begin
          table_log.push_back(r);
          // an aborted job's table load drains what it requested and starts nothing new
          if (abort_open[r.queue] && cycle > abort_at[r.queue] + ABORT_SLACK) begin
            late_table_bursts++;
            if (late_table_bursts <= 4)
              fail($sformatf(
                   "table burst of queue %0d at 0x%010h (engine %0d) %0d cycles after its abort",
                   r.queue,
                   r.addr,
                   r.id - int'(TF_DMA_CLIENT_TABLE0),
                   cycle - abort_at[r.queue]
                   ));
          end
        end
      end
    end
  end

  // Descriptor fetches in flight, answered in order on the ID of tf_qm, and the
  // cycle that takes the last beat of each queue's first descriptor after rst_n
  typedef struct {
    int queue;
    int beats_seen;
  } fetch_open_t;
  fetch_open_t fetches_open[$];
  longint first_arrival[8];

  // Data requests of each queue since rst_n (descriptor fetches and records left
  // out), and requests of a queue under reset past REQUEST_SLACK, which fail once
  // a test sets watch_requests
  longint data_read_first[8];
  longint data_read_last[8];
  longint data_write_last[8];
  bit watch_requests;
  longint late_requests;

  function automatic void late_request(string kind, int queue, int id, logic [39:0] addr,
                                       int beats);
    late_requests++;
    if (late_requests <= 8)
      fail($sformatf(
           "%s request of queue %0d (ID %0d, 0x%010h, %0d beats) %0d cycles after its reset write, more than %0d",
           kind, queue, id, addr, beats, cycle - abort_at[queue], REQUEST_SLACK));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fetches_open.delete();
      for (int q = 0; q < 8; q++) begin
        first_arrival[q] = -1;
        data_read_first[q] = -1;
        data_read_last[q] = -1;
        data_write_last[q] = -1;
      end
    end else begin
      if (tf_tb_top.axi_rvalid && tf_tb_top.axi_rready &&
          tf_tb_top.axi_rid == TF_DMA_CLIENT_QM && fetches_open.size() != 0) begin
        fetches_open[0].beats_seen++;
        if (fetches_open[0].beats_seen == 2 && first_arrival[fetches_open[0].queue] < 0)
          first_arrival[fetches_open[0].queue] = cycle;
        if (tf_tb_top.axi_rlast) void'(fetches_open.pop_front());
      end

      if (tf_tb_top.axi_arvalid && tf_tb_top.axi_arready) begin
        int q;
        q = int'(tf_tb_top.axi_aruser);
        if (tf_tb_top.axi_arid == TF_DMA_CLIENT_QM) begin
          fetch_open_t f;
          f.queue = q;
          f.beats_seen = 0;
          fetches_open.push_back(f);
        end else begin
          if (data_read_first[q] < 0) data_read_first[q] = cycle;
          data_read_last[q] = cycle;
        end
        if (watch_requests && abort_open[q] && cycle > abort_at[q] + REQUEST_SLACK)
          late_request("read", q, int'(tf_tb_top.axi_arid), tf_tb_top.axi_araddr,
                       int'(tf_tb_top.axi_arlen) + 1);
      end

      // records of aborted jobs are written after the reset, on the ID of tf_qm
      if (tf_tb_top.axi_awvalid && tf_tb_top.axi_awready &&
          tf_tb_top.axi_awid != TF_DMA_CLIENT_QM) begin
        int q;
        q = int'(tf_tb_top.axi_awuser);
        data_write_last[q] = cycle;
        if (watch_requests && abort_open[q] && cycle > abort_at[q] + REQUEST_SLACK)
          late_request("write", q, int'(tf_tb_top.axi_awid), tf_tb_top.axi_awaddr,
                       int'(tf_tb_top.axi_awlen) + 1);
      end
    end
  end

  // Soft reset seen against the unit reset net. The net is watched only, to
  // find the cycles of assertion and release; every check is made at the ports.
  // STATUS reads busy = 1 from the cycle after the CTRL write is taken (the
  // write is applied then) until the release, and 0 from the release on.
  typedef enum {
    STATUS_IDLE,
    STATUS_BUSY
  } status_rule_t;

  typedef struct {
    longint offered;
    longint accepted;
    longint answered;
    logic [15:0] addr;
    logic [31:0] data;
    logic [1:0] resp;
    status_rule_t rule;
  } lite_read_t;

  bit soft_watch;
  lite_read_t lite_reads[$];
  longint soft_taken_at = -1;
  longint soft_ctrl_at = -1;
  longint unit_reset_at = -1;
  longint unit_release_at = -1;
  longint lite_in_reset;
  status_rule_t status_rule = STATUS_IDLE;
  bit ctrl_taken;
  bit ar_offered;
  longint offered_at;
  lite_read_t open_reads[$];
  wire unit_rst_n = tf_tb_top.u_dut.top_unit_rst_n;

  always @(posedge clk) begin
    if (!rst_n || !soft_watch) begin
      ar_offered <= 0;
      open_reads.delete();
      ctrl_taken <= 0;
    end else begin
      // unit reset edges of the soft reset now running
      if (status_rule == STATUS_BUSY && !unit_rst_n && unit_reset_at < 0) unit_reset_at = cycle;
      if (status_rule == STATUS_BUSY && unit_rst_n && unit_reset_at >= 0) begin
        unit_release_at = cycle;
        status_rule = STATUS_IDLE;
      end

      // nothing taken while the units are in reset
      if (!unit_rst_n &&
          ((tf_tb_top.axil_arvalid && tf_tb_top.axil_arready) ||
           aw_taken || w_taken)) begin
        lite_in_reset++;
        if (lite_in_reset <= 4)
          fail($sformatf("AXI4-Lite handshake (AR %0d, AW %0d, W %0d) %0d cycles after the unit reset",
                         tf_tb_top.axil_arvalid && tf_tb_top.axil_arready, aw_taken, w_taken,
                         cycle - unit_reset_at));
      end

      // reads, answered in order, the next AR possibly offered before the last R
      if (open_reads.size() > 0 && tf_tb_top.axil_rvalid && tf_tb_top.axil_rready) begin
        lite_read_t answered_read;
        answered_read = open_reads.pop_front();
        answered_read.answered = cycle;
        answered_read.data = tf_tb_top.axil_rdata;
        answered_read.resp = tf_tb_top.axil_rresp;
        lite_reads.push_back(answered_read);
      end
      if (tf_tb_top.axil_arvalid && !ar_offered) begin
        offered_at = cycle;
        ar_offered <= 1;
      end
      if (tf_tb_top.axil_arvalid && tf_tb_top.axil_arready) begin
        lite_read_t taken_read;
        taken_read.offered = offered_at;
        taken_read.accepted = cycle;
        taken_read.addr = tf_tb_top.axil_araddr;
        taken_read.rule = status_rule;
        open_reads.push_back(taken_read);
        ar_offered <= 0;
      end

      // CTRL soft reset writes, busy from their B handshake
      if (lite_write && lite_write_addr == 16'(TF_REG_CTRL) && lite_write_strb[0] &&
          lite_write_data[0]) begin
        ctrl_taken <= 1;
        soft_taken_at = cycle;
        unit_reset_at = -1;
        unit_release_at = -1;
        status_rule = STATUS_BUSY;
      end
      if (tf_tb_top.axil_bvalid && tf_tb_top.axil_bready && ctrl_taken) begin
        soft_ctrl_at = cycle;
        ctrl_taken <= 0;
      end
    end
  end

  class corner_c;

    // Job file entries

    task automatic load_jobs();
      string file;
      u_host.dispatch_possible = 1;
      if (!$value$plusargs("jobs=%s", file)) begin
        fail("this test needs +jobs=FILE from gen_jobs.py");
        return;
      end
      void'(u_decode.d.load(file));
    endtask

    function automatic int entry_queue(int index);
      return u_decode.entries[index].queue;
    endfunction

    function automatic logic [39:0] entry_address(int index, int lo_word);
      return u_decode.d.address(u_decode.entries[index].desc, lo_word);
    endfunction

    function automatic int entry_status(int index);
      return u_decode.results[u_decode.entries[index].result].status;
    endfunction

    function automatic bit entry_before(int index);
      return (u_decode.entries[index].flags & FLAG_BEFORE_RST) != 0;
    endfunction

    // Posts one entry without a doorbell; may_drop for jobs that a reset can swallow
    task automatic post_entry(int index, bit may_drop = 0, bit abort_ok = 1);
      int allowed;
      u_decode.d.prepare(u_decode.entries[index]);
      allowed = status_bit(entry_status(index));
      if (abort_ok && (u_decode.entries[index].flags & FLAG_ABORT_OK) != 0)
        allowed |= status_bit(TF_STATUS_ABORTED);
      u_host.h.post(entry_queue(index), u_decode.entries[index].desc, allowed, may_drop);
    endtask

    // Posts the entries of a queue from before or after the reset of a reset test
    task automatic post_queue(int queue, bit may_drop = 0, bit first_phase = 0, bit abort_ok = 1);
      foreach (u_decode.entries[i])
      if (!u_decode.entries[i].wait_only && entry_queue(i) == queue && entry_before(i) == first_phase)
        post_entry(i, may_drop, abort_ok);
      u_host.h.doorbell(queue);
    endtask

    task automatic finish(int queue, int timeout = 2_000_000);
      u_host.h.doorbell(queue);
      u_host.h.wait_completions(queue, timeout);
      u_decode.d.check_taken();
    endtask

    // Load starts of the job whose input is at addr: bursts at its first beat
    function automatic int load_starts(logic [39:0] addr, longint after = 0);
      int count = 0;
      foreach (load_log[i]) if (load_log[i].addr == addr && load_log[i].at >= after) count++;
      return count;
    endfunction

    function automatic longint input_beats_read(logic [39:0] addr, int bytes, longint limit_cycle);
      longint beats = 0;
      foreach (load_log[i])
      if (load_log[i].at < limit_cycle && load_log[i].addr >= addr &&
          longint'(load_log[i].addr) < longint'(addr) + bytes)
        beats += load_log[i].beats;
      return beats;
    endfunction

    // Utilization of the four engines: engine cycles of the checked jobs over four times the
    // cycles from the first doorbell to the last write response
    function automatic real utilization();
      longint span;
      span = u_decode.last_write_response - first_doorbell;
      if (span <= 0) return 0.0;
      return real'(u_decode.d.engine_cycles) / (4.0 * real'(span));
    endfunction

    // Engines busy: loads of n K = 6,144 rate 1/3 jobs have been read
    task automatic wait_loaded(int jobs, int timeout = 400000);
      longint start = cycle;
      longint beats;
      do begin
        beats = 0;
        for (int q = 0; q < 8; q++) beats += u_decode.load_beats[q];
        if (beats * 32 >= longint'(jobs) * (3 * 6144 + 12)) break;
        @(posedge clk);
      end while (cycle < start + timeout);
      check(cycle < start + timeout, $sformatf("loads of %0d jobs not read in %0d cycles", jobs,
                                               timeout));
    endtask

    // Profile-only tests run as decode tests

    task automatic test_decode(string name);
      u_decode.d.run(name);
    endtask

    // The reset of queue 0 is written once its job has started in an engine, as
    // the scheduler monitor sees it at the ports of tf_sch. A slot is started a
    // few cycles before half-iteration 1, so a reset written half the MAP cycles
    // of a K = 6,144 half-iteration after the start reaches the engine near the
    // middle of it. Waiting for the load alone is not enough, because the job
    // can sit loaded in a preload slot until the engine's running job ends.

    task automatic reset_once_started(int index);
      int queue;
      logic [31:0] tag;
      int dispatch;
      longint start;
      longint loaded_at;
      int input_bytes;
      queue = entry_queue(index);
      tag = desc_word(u_decode.entries[index].desc, TF_DW_TAG);
      post_entry(index);
      u_host.h.doorbell(queue);
      input_bytes = int'(desc_word(u_decode.entries[index].desc, TF_DW_E) & 32'hF_FFFF);
      if (input_bytes == 0) input_bytes = 3 * (u_decode.d.field_k(u_decode.entries[index].desc) + 4);
      start = cycle;
      loaded_at = -1;
      dispatch = -1;
      while (dispatch < 0 && cycle < start + 400000) begin
        @(posedge clk);
        if (loaded_at < 0 && u_decode.load_beats[queue] * 32 >= longint'(input_bytes))
          loaded_at = cycle;
        foreach (sch_dispatches[i])
        if (job_tag(sch_dispatches[i].word) == tag && sch_dispatches[i].started >= 0) dispatch = i;
      end
      if (dispatch < 0) begin
        fail($sformatf("queue %0d job never started in an engine", queue));
        return;
      end
      $display("queue %0d job: dispatched to engine %0d slot %0d in cycle %0d, input read by %0d, started in %0d",
               queue, sch_dispatches[dispatch].engine, sch_dispatches[dispatch].slot,
               sch_dispatches[dispatch].at, loaded_at, sch_dispatches[dispatch].started);
      while (cycle < sch_dispatches[dispatch].started + map_cycles(6144) / 2) @(posedge clk);
      check_eq("output writes of queue 0 before its reset", u_decode.output_writes[queue], 0);
      $display("[%0d] queue %0d reset %0d cycles after its job started", cycle, queue,
               cycle - sch_dispatches[dispatch].started);
      u_host.h.queue_reset(queue);
      u_decode.d.check_taken();
      u_decode.load_reads[queue] = 0;
      u_decode.load_beats[queue] = 0;
      u_decode.output_writes[queue] = 0;
      u_host.h.enable_queue(queue);
    endtask

    // A queue reset mid-iteration while other queues keep the other engines busy: each of
    // them must have read input before the reset and written output after it
    task automatic test_queue_reset_mid();
      longint reset_at;
      int active;
      load_jobs();
      u_decode.d.memory(1, 60, 20);
      for (int q = 0; q < 4; q++) u_decode.d.setup(q);

      // queue 0 starts once the long jobs of the other three have been read
      for (int q = 1; q < 4; q++) begin
        fork
          automatic int queue = q;
          u_decode.d.run_queue(queue);
        join_none
      end
      wait_loaded(3);
      foreach (u_decode.entries[i]) begin
        if (entry_queue(i) != 0) continue;
        if (u_decode.entries[i].wait_only) finish(0);
        else if ((u_decode.entries[i].flags & FLAG_RESET_DECODE) != 0) reset_once_started(i);
        else post_entry(i);
      end
      finish(0);
      wait fork;
      u_decode.d.check_taken();
      check_eq("queue resets issued", reset_writes[0], 1);
      reset_at = abort_at[0];
      active = 0;
      for (int q = 1; q < 4; q++) begin
        bit loaded = 0;
        bit written = 0;
        foreach (load_log[i]) if (load_log[i].queue == q && load_log[i].at < reset_at) loaded = 1;
        foreach (write_log[i])
        if (write_log[i].queue == q && write_log[i].id == int'(TF_DMA_CLIENT_OUT) &&
            write_log[i].at > reset_at)
          written = 1;
        if (loaded && written) active++;
      end
      $display("queue 0 reset at cycle %0d with %0d other queues decoding across it", reset_at,
               active);
      check(active == 3, $sformatf("%0d of 3 other queues decoded across the reset of queue 0",
                                   active));
      check_eq("jobs of queue 0 ended ABORTED", u_decode.d.jobs_aborted, 1);
    endtask

    // An aborted table load: reset queue 0 as its table's first burst is issued
    task automatic test_table_abort();
      longint start;
      int first_table;
      load_jobs();
      u_decode.d.memory(20, 60, 20);
      for (int q = 0; q < 2; q++) if (u_decode.cfg[q].valid) u_decode.d.setup(q);
      foreach (u_decode.entries[i]) begin
        if (u_decode.entries[i].wait_only || entry_queue(i) != 0) continue;
        post_entry(i);
        break;
      end
      first_table = table_log.size();
      u_host.h.allow_status(0, TF_STATUS_ABORTED);
      u_host.h.doorbell(0);
      start = cycle;
      while (table_log.size() <= first_table && cycle <= start + 100000) @(posedge clk);
      check(table_log.size() > first_table, "the table job issued no table read");
      u_host.h.queue_reset(0);
      u_decode.d.check_taken();
      check_eq("aborted jobs", u_decode.d.jobs_aborted, 1);
      $display("table bursts after the abort: %0d", late_table_bursts);

      // the engine and its loader serve the next table job and a job of queue 1
      u_host.h.enable_queue(0);
      begin
        bit first = 1;
        foreach (u_decode.entries[i]) begin
          if (u_decode.entries[i].wait_only || entry_queue(i) != 0) continue;
          if (first) begin
            first = 0;
            continue;
          end
          post_entry(i);
        end
      end
      post_queue(1);
      finish(0);
      finish(1);
    endtask

    // Queue resets timed from the arrival of a descriptor

    // A fresh block and host for each round of a sweep
    task automatic restart();
      tf_tb_top.assert_reset();
      u_host.forget_all();
      repeat (4) @(posedge clk);
      tf_tb_top.release_reset();
      repeat (10) @(posedge clk);
      for (int q = 0; q < 8; q++) begin
        u_decode.load_reads[q] = 0;
        u_decode.load_beats[q] = 0;
        u_decode.output_writes[q] = 0;
        u_decode.unit_reads[q] = 0;
      end
    endtask

    // Writes QCTRL reset so that the slave takes it delay cycles after the cycle that
    // takes the last beat of the queue's first descriptor. Both are seen in the
    // falling edge before their cycle, and the idle slave takes a write offered there
    // at the next rising edge. Returns the offset that the write got, or -1.
    task automatic reset_after_descriptor(int queue, int delay, output int offset);
      longint arrival;
      longint limit;
      offset = -1;
      arrival = -1;
      limit = cycle + 20000;
      while (arrival < 0 && cycle < limit) begin
        @(negedge clk);
        if (first_arrival[queue] >= 0) arrival = first_arrival[queue];
        else if (tf_tb_top.axi_rvalid && tf_tb_top.axi_rready &&
                 tf_tb_top.axi_rid == TF_DMA_CLIENT_QM && fetches_open.size() != 0 &&
                 fetches_open[0].queue == queue && fetches_open[0].beats_seen == 1)
          arrival = cycle;
      end
      if (arrival < 0) begin
        fail($sformatf("no descriptor of queue %0d arrived within 20000 cycles", queue));
        return;
      end
      while (cycle < arrival + delay) @(negedge clk);
      u_host.h.reg_write(tenant_reg(queue, TF_TQ_CTRL), 32'(1 << TF_QCTRL_RESET_BIT), OKAY);
      offset = int'(abort_at[queue] - first_arrival[queue]);
      check_eq($sformatf("queue %0d reset write offset from its first descriptor", queue),
               offset, delay);
    endtask

    // Reads QSTATUS back to back until reset busy clears. took is the cycles from the
    // reset write to the read that showed it, or -1 when the sweep gave up.
    task automatic reset_end(int queue, output logic [31:0] status, output longint took);
      longint written = abort_at[queue];
      do u_host.h.queue_status(queue, status);
      while (status[TF_QSTAT_RESET_BUSY_BIT] && cycle < written + RESET_GIVE_UP);
      took = status[TF_QSTAT_RESET_BUSY_BIT] ? -1 : cycle - written;
      if (took < 0)
        fail($sformatf("queue %0d reset busy %0d cycles after its write (QSTATUS 0x%08h), bound %0d",
                       queue, cycle - written, status, RESET_BOUND));
      else
        check(took <= RESET_BOUND, $sformatf(
              "queue %0d reset busy cleared %0d cycles after its write, bound %0d", queue, took,
              RESET_BOUND));
    endtask

    // Cycles from the reset write of the queue to its last data request, 0 for none after it
    function automatic longint requests_after(int queue);
      longint last = data_read_last[queue] > data_write_last[queue] ? data_read_last[queue] :
          data_write_last[queue];
      return last > abort_at[queue] ? last - abort_at[queue] : 0;
    endfunction

    function automatic void kind_entries(int queue, bit table_mode, ref int indices[$]);
      int all[$];
      void'(queue_entries(queue, all));
      indices.delete();
      foreach (all[n])
      if (u_decode.d.word0_bit(u_decode.entries[all[n]].desc, TF_D0_ILV_BIT) == table_mode)
        indices.push_back(all[n]);
    endfunction

    function automatic string kind_name(bit table_mode, bit behind);
      string name;
      name = table_mode ? "table jobs" : "QPP jobs";
      if (behind) name = {name, " with queue 1 behind"};
      return name;
    endfunction

    // One round: queue 0's three jobs, queue 1's three behind them if asked, and the
    // reset of queue 0 delay cycles after its first descriptor. The jobs of queue 0
    // cannot end in that time, so ABORTED is the only status allowed.
    task automatic load_reset_round(bit table_mode, bit behind, int delay, output longint took);
      int jobs[$];
      int others[$];
      int offset;
      int taken;
      int aborted;
      logic [31:0] status;
      string what;
      what = $sformatf("%s, reset %0d cycles after the first descriptor", kind_name(table_mode,
                       behind), delay);
      took = -1;
      restart();
      u_decode.d.memory(16, 40, 0);
      u_decode.d.setup(0);
      if (behind) u_decode.d.setup(1);
      kind_entries(0, table_mode, jobs);
      kind_entries(1, table_mode, others);
      foreach (jobs[n]) begin
        u_decode.d.prepare(u_decode.entries[jobs[n]]);
        u_host.h.post(0, u_decode.entries[jobs[n]].desc, status_bit(TF_STATUS_ABORTED));
      end
      u_host.h.doorbell(0);
      if (behind) begin
        foreach (others[n]) post_entry(others[n], 0, 0);
        u_host.h.doorbell(1);
      end
      aborted = u_decode.d.jobs_aborted;

      reset_after_descriptor(0, delay, offset);
      if (offset < 0) return;
      reset_end(0, status, took);
      if (took < 0) return;
      u_host.h.reset_finished(0, status);
      u_decode.d.check_taken();
      if (behind) begin
        u_host.h.wait_completions(1, 20000);
        u_decode.d.check_taken();
      end

      // a second record of an aborted job would come in now
      u_host.h.collect(0, taken);
      check_eq({what, ": records of queue 0 after its reset ended"}, taken, 0);
      $display("[%0d] %s: reset ended %0d cycles after its write, %0d jobs ABORTED, last request of queue 0 %0d cycles after the write",
               cycle, what, took, u_decode.d.jobs_aborted - aborted, requests_after(0));
    endtask

    // Queue reset swept over the start of a load, for table and QPP jobs, alone and
    // with another queue's load behind, one rst_n per round. The kinds are bits 0
    // to 3 of +reset_kinds (table alone, table behind, QPP alone, QPP behind), and
    // the delays run from +reset_first to 30 in steps of +reset_step.
    task automatic test_queue_reset_load();
      int kinds;
      int first;
      int step;
      load_jobs();
      if (!$value$plusargs("reset_kinds=%h", kinds)) kinds = 'hF;
      if (!$value$plusargs("reset_first=%d", first)) first = 0;
      if (!$value$plusargs("reset_step=%d", step)) step = 1;
      watch_requests = 1;
      for (int kind = 0; kind < 4; kind++) begin
        bit table_mode;
        bit behind;
        longint most;
        int rounds;
        int ended;
        int errors_before;
        table_mode = kind < 2;
        behind = kind % 2;
        most = 0;
        rounds = 0;
        ended = 0;
        errors_before = errors;
        if (!kinds[kind]) continue;
        for (int delay = first; delay <= 30; delay += step) begin
          longint took;
          load_reset_round(table_mode, behind, delay, took);
          rounds++;
          if (took >= 0) ended++;
          if (took > most) most = took;
        end
        $display("%s: %0d delays, %0d resets ended, the slowest after %0d cycles (bound %0d), %0d errors",
                 kind_name(table_mode, behind), rounds, ended, most, RESET_BOUND,
                 errors - errors_before);
      end
      watch_requests = 0;
      check_eq("requests of queue 0 too long after its reset writes", late_requests, 0);
    endtask

    // A demap job whose reads are all requested, reset 14 to 30 cycles after its
    // descriptor arrives: it cannot reach its end, so it must end ABORTED.
    task automatic test_demap_reset();
      int jobs[$];
      load_jobs();
      void'(queue_entries(0, jobs));
      check_eq("demap jobs in the file", jobs.size(), 1);
      if (jobs.size() != 1) return;
      watch_requests = 1;
      for (int delay = 14; delay <= 30; delay++) begin
        int offset;
        longint took;
        logic [31:0] status;
        restart();
        u_decode.d.memory(4, 12, 0);
        u_decode.d.setup(0);
        post_entry(jobs[0], 0, 0);
        u_host.h.doorbell(0);
        reset_after_descriptor(0, delay, offset);
        if (offset < 0) continue;
        reset_end(0, status, took);
        if (took < 0) continue;
        u_host.h.reset_finished(0, status);
        u_decode.d.check_taken();
        $display("[%0d] demap job reset %0d cycles after its descriptor: first read %s, reset ended after %0d cycles, last request %0d cycles after the write",
                 cycle, delay, data_read_first[0] < 0 ? "none" : $sformatf(
                 "%0d cycles after the write", data_read_first[0] - abort_at[0]), took,
                 requests_after(0));
      end
      watch_requests = 0;
      check_eq("requests of queue 0 too long after its reset writes", late_requests, 0);
    endtask

    // Resets in the middle of decode traffic on every engine, or alone
    // Resets in the middle of decode traffic on every engine, or alone

    // Long jobs of queues 0 to 4 fill both slots of the four engines. Unless others_finish,
    // the reset may swallow every one of them.
    task automatic start_traffic(bit others_finish = 0);
      for (int q = 0; q < 5; q++) begin
        u_decode.d.setup(q);
        if (q == 0 || !others_finish) post_queue(q, 1, 1);
        else post_queue(q, 0, 1, 0);
      end
      wait_loaded(5);
      u_host.h.wait_cycles(random_range(1000, 3000));
      $display("[%0d] traffic: %0d load bursts, %0d output writes", cycle, load_log.size(),
               u_decode.d.total(u_decode.output_writes));
    endtask

    // After any reset: queue 5 decodes its jobs against the model
    task automatic decode_after(string what);
      int checked;
      checked = u_decode.d.jobs_checked;
      u_decode.d.setup(5);
      post_queue(5);
      u_host.h.wait_completions(5, 400000);
      u_decode.d.check_taken();
      check_eq($sformatf("jobs decoded after %s", what), u_decode.d.jobs_checked - checked, 2);
    endtask

    task automatic no_master_traffic(int cycles, string what);
      longint start = cycle;
      int reads = 0;
      while (cycle < start + cycles) begin
        @(posedge clk);
        if (tf_tb_top.axi_arvalid || tf_tb_top.axi_awvalid) reads++;
      end
      check_eq($sformatf("AXI4 requests %s", what), reads, 0);
    endtask

    task automatic test_rst_n(bit traffic);
      logic [31:0] data;
      logic [1:0] read_resp;
      logic [1:0] write_resp;
      bit read_answered;
      bit write_answered;
      longint released;
      load_jobs();
      u_decode.d.memory(20, 60, 20);
      if (traffic) start_traffic();

      tf_tb_top.assert_reset();
      u_host.forget_all();
      repeat (random_range(1, 6)) @(posedge clk);
      tf_tb_top.release_reset();
      released = tf_tb_top.u_axil.cycle;

      // a register read and a doorbell offered in the first cycle after the release
      fork
        tf_tb_top.u_axil.read_raw(TF_REG_CONFIG, data, read_resp, read_answered);
        tf_tb_top.u_axil.write_raw(tenant_reg(2, TF_TQ_DESC_TAIL), 32'h5, 4'hF, write_resp,
                                   write_answered);
      join
      check(read_answered && write_answered, "accesses at the release not answered");
      check_eq("CONFIG read at the release", data, 32'h0460_0884);
      check_eq("CONFIG read response", read_resp, OKAY);
      check_eq("doorbell response at the release", write_resp, OKAY);
      check(tf_tb_top.u_axil.last_read_accept > released + 2 &&
                tf_tb_top.u_axil.last_write_accept > released + 2,
            "access accepted within two cycles of the release");
      no_master_traffic(500, "after rst_n with no queue set up");
      for (int q = 0; q < 8; q++)
      u_host.h.reg_expect(tenant_reg(q, TF_TQ_STATUS), 32'h10, $sformatf(
                          "queue %0d QSTATUS after rst_n", q), 32'h000F_033F);
      for (int q = 0; q < 8; q++) u_decode.d.queue_jobs[q] = 0;
      decode_after("rst_n");
    endtask

    task automatic test_soft_reset(bit traffic);
      logic [31:0] status;
      logic [1:0] resp;
      bit answered;
      bit idle_seen;
      int refused;
      longint ctrl_at;
      int fetches;
      load_jobs();
      u_decode.d.memory(20, 60, 20);
      if (traffic) start_traffic();
      for (int q = 0; q < 5; q++) u_host.h.allow_status(q, TF_STATUS_ABORTED);

      u_host.h.reg_write(TF_REG_CTRL, 1, OKAY);
      ctrl_at = cycle;

      // writes during the reset are refused, and the first one after it sticks
      refused = 0;
      idle_seen = 0;
      forever begin
        tf_tb_top.u_axil.write_raw(TF_REG_DRR_QUANTUM, 32'h77, 4'hF, resp, answered);
        check(answered, "DRR_QUANTUM write during the soft reset not answered");
        if (resp == OKAY) break;
        check_eq("write response during the soft reset", resp, SLVERR);
        check(!idle_seen, "a write was refused after STATUS read 0");
        refused++;
        u_host.h.reg_read(TF_REG_STATUS, status);
        if (status[0] == 0) idle_seen = 1;
        if (cycle > ctrl_at + SOFT_RESET_LIMIT) begin
          fail($sformatf("soft reset still refusing writes after %0d cycles", SOFT_RESET_LIMIT));
          break;
        end
      end
      $display("[%0d] soft reset: %0d writes refused over %0d cycles", cycle, refused,
               cycle - ctrl_at);
      if (traffic) check(refused > 0, "no write was refused during the soft reset");
      // a doorbell right behind it is taken, though the ring size of 0 fetches nothing
      tf_tb_top.u_axil.write_raw(tenant_reg(2, TF_TQ_DESC_TAIL), 32'h5, 4'hF, resp, answered);
      check(answered && resp == OKAY, "doorbell right after the soft reset not taken");
      u_host.h.reg_expect(TF_REG_DRR_QUANTUM, 32'h77, "DRR_QUANTUM written as the soft reset ended");
      u_host.h.reg_expect(TF_REG_STATUS, 0, "STATUS after the soft reset");

      // no descriptor fetch after the CTRL write, nothing on the bus until a queue is set up
      fetches = 0;
      foreach (fetch_log[i])
      if (fetch_log[i].at > ctrl_at + FETCH_SLACK) begin
        fetches++;
        if (fetches == 1)
          fail($sformatf("descriptor fetch of queue %0d %0d cycles after the soft reset write",
                         fetch_log[i].queue, fetch_log[i].at - ctrl_at));
      end
      no_master_traffic(500, "after the soft reset with no queue set up");

      soft_cleanup(traffic);
      u_host.h.reg_write(TF_REG_DRR_QUANTUM, 64, OKAY);
      u_tests.t.check_reset_values("after the soft reset");
      decode_after("the soft reset");
    endtask

    // STATUS reads around the unit reset of a soft reset

    // Waits from a falling edge for the falling edge inside the given cycle, so
    // that a request started there is offered in that cycle.
    task automatic wait_cycle(longint target);
      while (cycle < target) @(negedge clk);
    endtask

    task automatic status_read(output logic [31:0] data);
      logic [1:0] resp;
      bit answered;
      tf_tb_top.u_axil.read_raw(TF_REG_STATUS, data, resp, answered);
      check(answered, "STATUS read not answered");
    endtask

    // Returns in the falling edge of the first cycle after the unit reset, or
    // at once when that cycle has passed
    task automatic wait_release(longint limit);
      @(negedge clk);
      while (unit_release_at < 0 && !(unit_rst_n && unit_reset_at >= 0) && cycle < limit)
        @(negedge clk);
    endtask

    // Checks the STATUS reads of one soft reset by their AR handshake cycle.
    // A cycle from 2 before to 2 after the assertion is marked in window when
    // ARVALID of a STATUS read was high in it, whether the slave took the read
    // there or held it. Offers in the unit reset and in the first cycle after
    // it are marked in offered.
    function automatic void soft_round_check(int first, string what, ref bit window[int],
                                             ref bit offered[int]);
      longint assert_at = unit_reset_at;
      longint release_at = unit_release_at;
      string reads = "";
      check(assert_at > soft_taken_at && release_at > assert_at, $sformatf(
            "%s: unit reset not seen (assertion %0d, release %0d cycles after the CTRL write)",
            what, assert_at - soft_taken_at, release_at - soft_taken_at));
      if (!(assert_at > soft_taken_at && release_at > assert_at)) return;

      for (int i = first; i < lite_reads.size(); i++) begin
        lite_read_t r = lite_reads[i];
        longint offset = r.accepted - assert_at;
        if (r.addr != 16'(TF_REG_STATUS)) continue;
        check_eq($sformatf("%s: STATUS read response", what), r.resp, OKAY);
        if (r.rule == STATUS_BUSY)
          check(r.data == 1, $sformatf(
                "%s: STATUS read with its AR handshake at offset %0d from the unit reset (%0d cycles from the CTRL B handshake, release at offset %0d) returned 0x%08h, expected 0x1",
                what, offset, r.accepted - soft_ctrl_at, release_at - assert_at, r.data));
        else
          check(r.data == 0, $sformatf(
                "%s: STATUS read with its AR handshake at offset %0d from the unit reset (release at offset %0d) returned 0x%08h, expected 0x0",
                what, offset, release_at - assert_at, r.data));

        for (longint c = r.offered; c <= r.accepted; c++)
          if (c >= assert_at - 2 && c <= assert_at + 2) window[int'(c - assert_at)] = 1;
        if (r.offered >= assert_at && r.offered <= assert_at + 2 && r.offered < release_at)
          offered[int'(r.offered - assert_at)] = 1;
        if (r.offered == release_at) offered[AT_RELEASE] = 1;
        if (r.accepted >= assert_at - 8)
          reads = {reads, $sformatf(" %0d/%0d/%0d:%0h", r.offered - assert_at, offset,
                                    r.answered - assert_at, r.data)};
      end
      $display(
          "[%0d] %s: CTRL B handshake at offset %0d, release at %0d, STATUS reads near the assertion (offer/AR/R offset:data)%s",
          cycle, what, soft_ctrl_at - assert_at, release_at - assert_at, reads);
    endfunction

    // Offers a STATUS read in the first cycle after the unit reset
    task automatic read_at_release(longint limit, output logic [31:0] data);
      wait_release(limit);
      status_read(data);
    endtask

    // Offers a STATUS read in the given cycle of the unit reset
    task automatic read_in_reset(int offset, longint limit, output logic [31:0] data);
      while (unit_rst_n && cycle < limit) @(negedge clk);
      wait_cycle(cycle + offset);
      status_read(data);
    endtask

    // DRR_QUANTUM written in the cycle after the one in which busy read 0, then read back
    task automatic quantum_after_busy(string what);
      logic [31:0] quantum;
      logic [1:0] resp;
      bit answered;
      quantum = 32'(random_range(1, 16'hFFFF));
      if (quantum == 64) quantum = 65;
      tf_tb_top.u_axil.write_raw(TF_REG_DRR_QUANTUM, quantum, 4'hF, resp, answered);
      check(answered, $sformatf("%s: DRR_QUANTUM write after busy read 0 not answered", what));
      check_eq($sformatf("%s: DRR_QUANTUM write response after busy read 0", what), resp, OKAY);
      u_host.h.reg_expect(TF_REG_DRR_QUANTUM, quantum, $sformatf(
                          "%s: DRR_QUANTUM written after busy read 0", what));
    endtask

    // One soft reset. With READ_TRAIN a stream of STATUS reads starts lag
    // cycles after the CTRL write is offered and keeps ARVALID high until busy
    // reads 0 after the release. Offsets 0 to 2 offer one read in that cycle of
    // the unit reset, and AT_RELEASE one in the first cycle after it, and STATUS
    // is read again until busy reads 0.
    task automatic soft_reset_round(string what, bit traffic, int offset, int lag,
                                    ref bit window[int], ref bit offered[int]);
      logic [31:0] data;
      bit stop;
      int reads;
      int first;
      longint limit;
      first = lite_reads.size();
      data = 0;
      stop = 0;
      unit_reset_at = -1;
      unit_release_at = -1;
      if (traffic) u_decode.d.memory(20, 60, 0);
      @(negedge clk);
      limit = cycle + SOFT_RESET_LIMIT;

      if (offset == READ_TRAIN) begin
        fork
          u_host.h.reg_write(TF_REG_CTRL, 1, OKAY);
          begin
            repeat (lag) @(negedge clk);
            tf_tb_top.u_axil.read_stream(TF_REG_STATUS, stop, reads);
          end
          begin
            do @(posedge clk);
            while (!(tf_tb_top.axil_rvalid && tf_tb_top.axil_rready && !tf_tb_top.axil_rdata[0] &&
                     unit_release_at >= 0) && cycle < limit);
            stop = 1;
            check(cycle < limit, $sformatf("%s: STATUS busy after %0d cycles", what, SOFT_RESET_LIMIT));
            quantum_after_busy(what);
          end
        join
      end else begin
        fork
          u_host.h.reg_write(TF_REG_CTRL, 1, OKAY);
          if (offset == AT_RELEASE) read_at_release(limit, data);
          else read_in_reset(offset, limit, data);
        join

        // read held over the reset, or offered in its first cycle after
        if (data[0] || unit_release_at < 0) begin
          wait_release(limit);
          do status_read(data); while (data[0] && cycle < limit);
        end
        check(cycle < limit, $sformatf("%s: STATUS busy after %0d cycles", what, SOFT_RESET_LIMIT));
        quantum_after_busy(what);
      end
      soft_round_check(first, what, window, offered);
    endtask

    // Soft resets of an idle block, then of one with decode jobs on every engine
    task automatic test_soft_reset_status();
      load_jobs();
      u_decode.d.memory(20, 60, 20);
      soft_watch = 1;
      soft_status_rounds(0);
      soft_status_rounds(1);
      soft_watch = 0;
      check_eq("AXI4-Lite handshakes while the units were in reset", lite_in_reset, 0);

      u_host.h.reg_write(TF_REG_DRR_QUANTUM, 64, OKAY);
      u_tests.t.check_reset_values("after the soft resets");
      decode_after("the soft resets");
    endtask

    // Read streams first, which must keep ARVALID high in every cycle from 2
    // before to 2 after the assertion, then single reads offered in the unit
    // reset and in the first cycle after it
    task automatic soft_status_rounds(bit traffic);
      int offsets[4] = '{0, 1, 2, AT_RELEASE};
      bit window[int];
      bit offered[int];
      string kind;
      kind = traffic ? "decoding block" : "idle block";

      for (int lag = 0; lag < TRAIN_ROUNDS; lag++) begin
        soft_traffic(traffic);
        soft_reset_round($sformatf("%s, read stream, lag %0d", kind, lag), traffic, READ_TRAIN,
                         lag, window, offered);
        soft_cleanup(traffic);
      end
      for (int c = -2; c <= 2; c++)
        check(window.exists(c), $sformatf(
              "%s: ARVALID of no STATUS read high at offset %0d from the unit reset", kind, c));

      foreach (offsets[i]) begin
        for (int attempt = 0; attempt < 3 && !offered.exists(offsets[i]); attempt++) begin
          soft_traffic(traffic);
          soft_reset_round($sformatf("%s, offset %0d", kind, offsets[i]), traffic, offsets[i], 0,
                           window, offered);
          soft_cleanup(traffic);
        end
        if (offsets[i] == AT_RELEASE)
          check(offered.exists(AT_RELEASE), $sformatf(
                "%s: no STATUS read offered in the first cycle after the unit reset", kind));
        else
          check(offered.exists(offsets[i]), $sformatf(
                "%s: no STATUS read offered at offset %0d from the unit reset", kind, offsets[i]));
      end
    endtask

    // Long jobs of queues 0 to 4, two of them loaded
    task automatic soft_traffic(bit traffic);
      if (!traffic) return;
      for (int q = 0; q < 8; q++) u_decode.load_beats[q] = 0;
      u_decode.d.memory(20, 60, 20);
      for (int q = 0; q < 5; q++) begin
        u_decode.d.setup(q);
        post_queue(q, 1, 1);
      end
      wait_loaded(2);
      for (int q = 0; q < 5; q++) u_host.h.allow_status(q, TF_STATUS_ABORTED);
    endtask

    task automatic soft_cleanup(bit traffic);
      if (traffic)
        for (int q = 0; q < 5; q++) begin
          int taken;
          u_host.h.collect_by_phase(q, taken);
          u_host.h.forget_queue(q, "fetched before the soft reset but never completed");
        end
      u_decode.d.check_taken();
      u_host.forget_all();
    endtask

    // Queue reset of queue 0 with enable written back to back until it is taken, then a doorbell
    task automatic test_queue_reset(bit traffic);
      logic [31:0] status;
      int tries;
      int busy_reads;
      int taken;
      int queue;
      int checked;
      load_jobs();
      u_decode.d.memory(20, 60, 20);
      queue = 0;
      if (traffic) begin
        start_traffic(1);
        u_tests.t.wait_fetched(queue, u_host.desc_tail[queue]);
        foreach (u_host.pending[k]) if (u_host.pending[k].queue == queue) u_host.pending[k].may_drop = 0;
      end else begin
        u_decode.d.setup(queue);
      end

      u_host.h.allow_status(queue, TF_STATUS_ABORTED);
      u_host.h.reg_write(tenant_reg(queue, TF_TQ_CTRL), 32'(1 << TF_QCTRL_RESET_BIT), OKAY);
      tries = 0;
      busy_reads = 0;
      forever begin
        u_host.h.reg_write(tenant_reg(queue, TF_TQ_CTRL), 32'(1 << TF_QCTRL_ENABLE_BIT), OKAY);
        u_host.h.queue_status(queue, status);
        tries++;
        if (status[TF_QSTAT_RESET_BUSY_BIT]) begin
          busy_reads++;
          check_eq("enabled while the queue reset is busy", status[TF_QSTAT_ENABLED_BIT], 0);
        end
        if (status[TF_QSTAT_ENABLED_BIT]) break;
        if (tries > 20000) begin
          fail("enable never taken after the queue reset");
          break;
        end
      end
      $display("[%0d] queue reset: enable taken after %0d tries, %0d reads while busy", cycle,
               tries, busy_reads);
      if (traffic) check(busy_reads > 0, "the queue reset ended before the first enable");
      check_eq("QSTATUS after the reset and enable", status & 32'h000F_030E, 0);

      // records by phase, as the enable cleared CPL_TAIL
      u_host.h.collect_by_phase(queue, taken);
      u_host.h.forget_queue(queue, "fetched before the queue reset but never completed");
      u_decode.d.check_taken();
      u_host.h.expect_irq_status(queue, 3'b100, 3'b100);

      // the doorbell right behind the enable, with the host pointers cleared as the enable did
      u_host.desc_tail[queue] = 0;
      u_host.desc_head_seen[queue] = 0;
      u_host.posted_tags[queue].delete();
      u_host.cpl_head[queue] = 0;
      u_host.cpl_phase[queue] = 1;
      checked = u_decode.d.jobs_checked;
      post_queue(queue);
      u_host.h.wait_completions(queue, 400000);
      u_decode.d.check_taken();
      check_eq("jobs decoded after the queue reset", u_decode.d.jobs_checked - checked, 2);

      // other queues ran on, bit-exact
      if (traffic)
        for (int q = 1; q < 5; q++) begin
          u_host.h.wait_completions(q, 400000);
          u_decode.d.check_taken();
        end
    endtask

    // Design-review cases

    function automatic int queue_entries(int queue, ref int indices[$]);
      indices.delete();
      foreach (u_decode.entries[i])
      if (!u_decode.entries[i].wait_only && entry_queue(i) == queue) indices.push_back(i);
      return indices.size();
    endfunction

    function automatic int entry_bytes(int index);
      return int'(desc_word(u_decode.entries[index].desc, TF_DW_E) & 32'hF_FFFF);
    endfunction

    // DR-1: a HARQ combine job preempted in the middle of its fill
    task automatic test_harq_preempt();
      int harq[$];
      logic [39:0] input_addr;
      int input_bytes;
      longint total_beats;
      longint second_start;
      longint first_pass;
      longint doorbell;
      logic [39:0] harq_out;
      longint harq_beats;
      int preempted_of_queue[8];
      load_jobs();
      u_decode.d.memory(20, 60, 10);
      foreach (u_decode.cfg[q]) if (u_decode.cfg[q].valid) u_decode.d.setup(q);

      // four running jobs, three latency-class preloads, then the HARQ job in the last slot
      post_queue(1);
      wait_loaded(4);
      post_queue(6);
      while (u_decode.load_beats[6] * 32 < 3 * (3 * 2048 + 12) && cycle < 400000) @(posedge clk);
      if (u_decode.load_beats[6] * 32 < 3 * (3 * 2048 + 12))
        fail("the three jobs of queue 6 not loaded by cycle 400000");
      void'(queue_entries(0, harq));
      input_addr  = entry_address(harq[0], TF_DW_IN_LO);
      input_bytes = entry_bytes(harq[0]);
      total_beats = (input_bytes + 31) / 32;
      post_queue(0);
      while (input_beats_read(input_addr, input_bytes, cycle + 1) * 4 < total_beats &&
             cycle < 400000)
        @(posedge clk);
      if (input_beats_read(input_addr, input_bytes, cycle + 1) * 4 < total_beats)
        fail("a quarter of the HARQ job's input not read by cycle 400000");

      // the latency job finds no free slot and only the HARQ job to preempt
      doorbell = cycle;
      post_queue(7);
      finish(7, 100000);
      $display("latency job of queue 7 done %0d cycles after its doorbell", cycle - doorbell);
      finish(0);
      finish(6);
      finish(1);

      check_eq("load starts of the HARQ job", load_starts(input_addr), 2);
      void'(check_preemptions(preempted_of_queue));
      check_eq("preemptions of the HARQ job's queue", preempted_of_queue[0], 1);
      second_start = -1;
      foreach (load_log[i])
      if (load_log[i].addr == input_addr) begin
        if (second_start < 0 && load_log[i].at > doorbell) second_start = load_log[i].at;
      end
      // a load ends only after its HARQ output, so a cut fill left part of it unwritten
      harq_out = u_decode.d.harq_out_addr(0, u_decode.entries[harq[0]].desc);
      harq_beats = (u_decode.d.harq_bytes(u_decode.entries[harq[0]].desc) + 31) / 32;
      first_pass = 0;
      foreach (write_log[i])
      if (write_log[i].at < second_start && write_log[i].addr >= harq_out &&
          longint'(write_log[i].addr) < longint'(harq_out) + 32 * harq_beats)
        first_pass += write_log[i].beats;
      $display("HARQ job: %0d of %0d HARQ output beats written before its reload at cycle %0d",
               first_pass, harq_beats, second_start);
      check(second_start > 0 && first_pass < harq_beats,
            "the HARQ job was not preempted in the middle of its fill");
    endtask

    // Utilization four engines reach when only the load path holds them back. Fills run one
    // at a time, so the fourth engine starts after four fills and one drain, and the fills
    // of every job come before the last job decodes. A job ended early by its CRC keeps its
    // engine for the rest of the speculative half-iteration, except for each engine's last job.
    function automatic real ideal_utilization(int jobs, real job_cycles, real fill_cycles,
                                              real drain_cycles, real speculative_cycles);
      real per_engine;
      real wall;
      per_engine = real'(jobs) / 4.0 * (job_cycles + speculative_cycles) - speculative_cycles;
      wall = 4.0 * fill_cycles + drain_cycles + per_engine;
      if (real'(jobs) * fill_cycles + drain_cycles + job_cycles > wall)
        wall = real'(jobs) * fill_cycles + drain_cycles + job_cycles;
      return real'(jobs) * job_cycles / (4.0 * wall);
    endfunction

    // Beats a job reads over the one read channel: its E input LLRs and, in table mode, its
    // K table entries of 16 bits
    function automatic real read_beats(int index);
      desc_t desc = u_decode.entries[index].desc;
      logic [31:0] word0 = desc_word(desc, 0);
      int k = u_decode.d.field_k(desc);
      int e = int'(desc_word(desc, TF_DW_E) & 32'hF_FFFF);
      int beats = (e + 31) / 32;
      if (word0[TF_D0_ILV_BIT] == TF_ILV_TABLE) beats += (k + 15) / 16;
      return real'(beats);
    endfunction

    // One lap of 32 windows per 32 rows of stream 0 and 32 per 16 rows of streams 1 and 2,
    // plus the 100-cycle read latency of the memory model
    function automatic real fill_cycles(int k);
      int rows = (k + 4 + 31) / 32;
      return real'(32 * ((rows + 31) / 32) + 32 * ((rows + 15) / 16) + 100);
    endfunction

    // one load word per cycle, after the two cycles of the drain's first tile load
    function automatic real drain_cycles(int k);
      return real'(8 * ((k / 8 + 7) / 8) + 3);
    endfunction

    // The speculative half-iteration h + 1 from its start to the next start, less the
    // CRC verdict of h that ends the job during it. It is interleaved, and paced for
    // QPP with K / 8 odd, when h is odd.
    function automatic real speculative_cycles(int index);
      desc_t desc = u_decode.entries[index].desc;
      int k = u_decode.d.field_k(desc);
      int half = u_decode.results[u_decode.entries[index].result].half;
      bit paced = paced_job(desc) && half % 2 == 1;
      return real'(half_iteration_cycles(k, paced) - ((k + 15) / 16 + 3));
    endfunction

    // With per_engine, table reads name the engine of every job, and the busiest engine's
    // own work bounds the run as well. Jobs that stop early by CRC set speculative, and
    // each of them but the last on its engine holds the engine for its speculative
    // half-iteration. A fill holds the load path for its F cycles, or for the input and
    // table beats of its job at one beat per cycle when they take longer. Unless judged,
    // the figure is only reported.
    task automatic utilization_check(string what, int k, bit per_engine = 0, bit speculative = 0,
                                     bit judged = 1);
      real measured;
      real ideal;
      real job_cycles;
      real busiest;
      real extra;
      real beats;
      real fill;
      longint engine_sum[4];
      real engine_extra[4];
      real engine_last_extra[4];
      longint engine_last_read[4];
      int engine_jobs[4];
      extra = 0.0;
      if (speculative) begin
        foreach (u_decode.d.cycles_of[index]) extra += speculative_cycles(index);
        extra /= real'(u_decode.d.cycles_of.num());
      end
      beats = 0.0;
      foreach (u_decode.d.cycles_of[index]) beats += read_beats(index);
      beats /= real'(u_decode.d.cycles_of.num());
      fill = fill_cycles(k);
      if (beats > fill) fill = beats;
      job_cycles = real'(u_decode.d.engine_cycles) / real'(u_decode.d.jobs_checked);
      measured = utilization();
      ideal = ideal_utilization(u_decode.d.jobs_checked, job_cycles, fill, drain_cycles(k), extra);
      if (per_engine) begin
        foreach (engine_last_read[e]) engine_last_read[e] = -1;
        foreach (u_decode.d.cycles_of[index]) begin
          int engine = -1;
          longint read_at = -1;
          logic [39:0] table_addr = entry_address(index, TF_DW_TABLE_LO);
          foreach (table_log[i])
          if (engine < 0 && table_log[i].addr == table_addr) begin
            engine = table_log[i].id - int'(TF_DMA_CLIENT_TABLE0);
            read_at = table_log[i].at;
          end
          check(engine >= 0, $sformatf("no table read of job %0d", index));
          if (engine >= 0) begin
            real own_extra = speculative ? speculative_cycles(index) : 0.0;
            engine_sum[engine] += u_decode.d.cycles_of[index];
            engine_jobs[engine]++;
            engine_extra[engine] += own_extra;
            if (read_at > engine_last_read[engine]) begin
              engine_last_read[engine] = read_at;
              engine_last_extra[engine] = own_extra;
            end
          end
        end
        busiest = 0.0;
        foreach (engine_sum[e]) begin
          real own = real'(engine_sum[e]);
          if (engine_jobs[e] > 1) own += engine_extra[e] - engine_last_extra[e];
          if (own > busiest) busiest = own;
        end
        $display("%s: engine cycles per engine %0d, %0d, %0d, %0d", what, engine_sum[0],
                 engine_sum[1], engine_sum[2], engine_sum[3]);
        busiest += fill + drain_cycles(k);
        if (real'(u_decode.d.engine_cycles) / (4.0 * busiest) < ideal)
          ideal = real'(u_decode.d.engine_cycles) / (4.0 * busiest);
      end
      $display("%s: %0d jobs of %.0f engine cycles, %0d cycles from the first doorbell to the last write response",
               what, u_decode.d.jobs_checked, job_cycles, u_decode.last_write_response - first_doorbell);
      $display(
          "%s: fill %.0f (F %.0f, %.0f read beats), drain %.0f, speculative %.0f cycles per job",
          what, fill, fill_cycles(k), beats, drain_cycles(k), extra);
      tf_tb_top.u_load_mon.report(first_doorbell, u_decode.last_write_response);
      $display("%s: engine utilization %.1f%%, bound %.1f%%, target %.1f%%", what, 100.0 * measured,
               100.0 * ideal, 100.0 * (ideal - 0.02));
      if (!judged) begin
        $display("%s: the utilization is not judged in this test", what);
        return;
      end
      checks++;
      if (measured < ideal - 0.02)
        tf_tb_top.missed_target = $sformatf(
            "engine utilization %.1f%% below the target %.1f%%", 100.0 * measured,
            100.0 * (ideal - 0.02));
    endtask

    // DR-9: one weight-1 queue alone keeps the engines busy
    task automatic test_single_queue();
      load_jobs();
      u_decode.d.memory(100, 100, 0);
      u_decode.d.run_all();
      check_eq("jobs checked", u_decode.d.jobs_checked, u_decode.job_of_tag.size());
      $display("single weight-1 queue: %0d engine cycles per job in the cycle model (for information)",
               decode_cycles(6144, 12, 0));
      utilization_check("single weight-1 queue", 6144);
    endtask

    // DR-12: back-to-back early-terminated CCSDS table jobs, and the same with QPP
    task automatic test_table_early(bit tables, bit judged);
      load_jobs();
      u_decode.d.memory(100, 100, 0);
      u_decode.d.run_all();
      check_eq("jobs checked", u_decode.d.jobs_checked, u_decode.job_of_tag.size());
      utilization_check(tables ? "early-terminated table jobs" : "early-terminated QPP jobs", 8920,
                        tables, 1, judged);
    endtask

    // DR-11: two latency-class queues against busy engines
    task automatic test_latency_pair();
      int rounds;
      int latency_jobs;
      int preemptions;
      int preempted_of_queue[8];
      int indices[$];
      longint doorbell[2];
      longint ended[2];
      load_jobs();
      u_decode.d.memory(100, 100, 0);
      foreach (u_decode.cfg[q]) if (u_decode.cfg[q].valid) u_decode.d.setup(q);
      for (int q = 2; q < 8; q++) post_queue(q);
      wait_loaded(8);
      rounds = queue_entries(0, indices);
      latency_jobs = 0;
      for (int round = 0; round < rounds; round++) begin
        u_host.h.wait_cycles(random_range(1000, 4000));
        for (int q = 0; q < 2; q++) begin
          int mine[$];
          logic [31:0] status;
          void'(queue_entries(q, mine));
          u_host.h.reg_read(tenant_reg(q, TF_TQ_IRQ_STATUS), status);
          if (status != 0) u_host.h.reg_write(tenant_reg(q, TF_TQ_IRQ_STATUS), status);
          post_entry(mine[round]);
        end
        u_host.h.doorbell(0);
        u_host.h.doorbell(1);
        for (int q = 0; q < 2; q++) begin
          doorbell[q] = last_doorbell[q];
          ended[q] = -1;
        end
        while ((ended[0] < 0 || ended[1] < 0) && cycle <= doorbell[0] + 200000) begin
          @(posedge clk);
          for (int q = 0; q < 2; q++) if (ended[q] < 0 && irq[q]) ended[q] = cycle;
        end
        latency_jobs += 2;
        for (int q = 2; q < 8; q++)
        check(u_host.h.outstanding(q) != 0, $sformatf(
              "queue %0d ran out of work before round %0d of latency jobs ended", q, round));
        $display("latency round %0d: queue 0 done after %0d cycles, queue 1 after %0d", round,
                 ended[0] - doorbell[0], ended[1] - doorbell[1]);
        check(ended[0] >= 0 && ended[1] >= 0, "a latency-class job did not complete");
        begin
          longint first;
          first = (ended[0] < ended[1]) ? ended[0] - doorbell[0] : ended[1] - doorbell[1];
          check(first <= 16000, $sformatf(
                "first latency-class job took %0d cycles from its doorbell, target 16000", first));
        end
        for (int q = 0; q < 2; q++) begin
          u_host.h.wait_completions(q);
          u_decode.d.check_taken();
        end
      end
      for (int q = 2; q < 8; q++) finish(q);

      // preemptions at the ports of tf_sch, each charged to the job running on its engine
      preemptions = check_preemptions(preempted_of_queue);
      check(preemptions > 0, "no preemption happened, so the rule per running job was not exercised");
      check(preemptions <= latency_jobs, $sformatf(
            "%0d preemptions for %0d latency-class jobs", preemptions, latency_jobs));

      // the bus agrees: latency jobs load once, and every reload follows a preemption
      for (int q = 0; q < 8; q++) begin
        int mine[$];
        int reloads;
        void'(queue_entries(q, mine));
        if (mine.size() == 0) continue;
        if (q < 2) begin
          foreach (mine[n])
          check_eq($sformatf("load starts of latency job %0d of queue %0d", n, q), load_starts(
                   entry_address(mine[n], TF_DW_IN_LO)), 1);
        end else begin
          reloads = load_starts(entry_address(mine[0], TF_DW_IN_LO)) - mine.size();
          check(reloads >= 0 && reloads <= preempted_of_queue[q], $sformatf(
                "queue %0d: %0d reloads on the bus for %0d preemptions of its jobs", q, reloads,
                preempted_of_queue[q]));
        end
      end
    endtask

    // A cancel taken by an engine must empty a preload that has not started and is not latency
    // class, at most one cancel may fall in the run of each job, and the cancelled job goes
    // back to its queue with its word unchanged and is dispatched once more.
    function automatic int check_preemptions(ref int preempted_of_queue[8]);
      int per_running[int];
      int preempted[logic [31:0]];
      int dispatched[logic [31:0]];
      job_word_t first_word[logic [31:0]];
      int most;
      int most_displaced;
      int running_gone;

      foreach (sch_dispatches[i]) begin
        logic [31:0] tag;
        tag = job_tag(sch_dispatches[i].word);
        if (!dispatched.exists(tag)) begin
          dispatched[tag] = 0;
          first_word[tag] = sch_dispatches[i].word;
        end
        dispatched[tag]++;
        check(sch_dispatches[i].word == first_word[tag], $sformatf(
              "job %08h of queue %0d dispatched again at cycle %0d with another job word", tag,
              job_queue(sch_dispatches[i].word), sch_dispatches[i].at));
      end

      foreach (preempted_of_queue[q]) preempted_of_queue[q] = 0;
      running_gone = 0;
      check_eq("jobs returned to their queues", sch_returns.size(), sch_preemptions.size());
      foreach (sch_preemptions[n]) begin
        sch_preemption_t p;
        job_word_t displaced;
        job_word_t running;
        p = sch_preemptions[n];
        check(p.displaced >= 0, $sformatf(
              "cycle %0d: engine %0d took a cancel of slot %0d, which holds no dispatched job", p.at,
              p.engine, p.slot));
        check(p.running >= 0 && p.running != p.displaced, $sformatf(
              "cycle %0d: preemption on engine %0d before any other job started there", p.at,
              p.engine));
        if (p.displaced < 0 || p.running < 0 || p.running == p.displaced) continue;
        displaced = sch_dispatches[p.displaced].word;
        running = sch_dispatches[p.running].word;
        $display("preemption at cycle %0d: engine %0d slot %0d, job %08h of queue %0d out, job %08h of queue %0d running%s",
                 p.at, p.engine, p.slot, job_tag(displaced), job_queue(displaced), job_tag(running),
                 job_queue(running), p.running_on ? "" : " (already out of its slot)");
        check(!job_latency(displaced), $sformatf(
              "cycle %0d: latency-class job %08h of queue %0d preempted", p.at, job_tag(displaced),
              job_queue(displaced)));
        check(!p.displaced_started && sch_dispatches[p.displaced].started < 0, $sformatf(
              "cycle %0d: job %08h of queue %0d preempted after its start", p.at,
              job_tag(displaced), job_queue(displaced)));
        if (n < sch_returns.size())
          check(sch_returns[n].word == displaced && sch_returns[n].at >= p.at, $sformatf(
                "return %0d at cycle %0d is not the job cancelled at cycle %0d", n,
                sch_returns[n].at, p.at));
        if (!per_running.exists(p.running)) per_running[p.running] = 0;
        per_running[p.running]++;
        if (!preempted.exists(job_tag(displaced))) preempted[job_tag(displaced)] = 0;
        preempted[job_tag(displaced)]++;
        preempted_of_queue[job_queue(displaced)]++;
        if (!p.running_on) running_gone++;
      end

      most = 0;
      foreach (per_running[index]) begin
        job_word_t running;
        running = sch_dispatches[index].word;
        check(per_running[index] <= 1, $sformatf(
              "%0d preemptions on engine %0d during the run of job %08h of queue %0d",
              per_running[index], sch_dispatches[index].engine, job_tag(running),
              job_queue(running)));
        if (per_running[index] > most) most = per_running[index];
      end
      foreach (dispatched[tag])
      check_eq($sformatf("dispatches of job %08h", tag), dispatched[tag],
               1 + (preempted.exists(tag) ? preempted[tag] : 0));
      most_displaced = 0;
      foreach (preempted[tag]) if (preempted[tag] > most_displaced) most_displaced = preempted[tag];

      $display("preemptions: %0d in %0d running jobs (at most %0d in one), %0d with the running job already out of its slot",
               sch_preemptions.size(), per_running.size(), most, running_gone);
      $display("preempted jobs: %0d, at most %0d preemptions of one job", preempted.size(),
               most_displaced);
      $display("preemptions by displaced queue: %0d %0d %0d %0d %0d %0d %0d %0d",
               preempted_of_queue[0], preempted_of_queue[1], preempted_of_queue[2],
               preempted_of_queue[3], preempted_of_queue[4], preempted_of_queue[5],
               preempted_of_queue[6], preempted_of_queue[7]);
      return sch_preemptions.size();
    endfunction

    // DR-14: a table rewritten in memory and loaded on another engine is never reused stale
    task automatic test_table_rewrite();
      int jobs[$];
      int blocker[$];
      logic [39:0] table_addr;
      int marks[3];
      int engines[3];
      load_jobs();
      u_decode.d.memory(20, 60, 10);
      u_decode.d.setup(3);
      u_decode.d.setup(1);
      void'(queue_entries(3, jobs));
      void'(queue_entries(1, blocker));
      table_addr = entry_address(jobs[0], TF_DW_TABLE_LO);

      marks[0] = table_log.size();
      post_entry(jobs[0]);
      finish(3);
      engines[0] = table_engine(marks[0], 3);

      // a long job holds engine 0, software rewrites the table, and a reload goes elsewhere
      post_entry(blocker[0]);
      u_host.h.doorbell(1);
      wait_loaded(1);
      for (int b = 0; b < 2 * 2048 / 32; b++)
      tf_tb_top.u_mem.poke_beat(table_addr + 40'(32 * b), tf_tb_top.u_mem.peek_beat(
                                table_addr + 40'h1_0000 + 40'(32 * b)));
      marks[1] = table_log.size();
      post_entry(jobs[1]);
      finish(3);
      engines[1] = table_engine(marks[1], 3);
      finish(1);

      // the reuse job goes back to engine 0, whose set of the old table must be invalid
      marks[2] = table_log.size();
      post_entry(jobs[2]);
      finish(3);
      engines[2] = table_engine(marks[2], 3);
      $display("table engines: first %0d, rewrite %0d, reuse %0d (-1 for no table read)",
               engines[0], engines[1], engines[2]);
      check(engines[0] >= 0 && engines[1] >= 0 && engines[0] != engines[1],
            "the rewritten table was not loaded on another engine than the first");
      check(engines[2] == engines[0], "the reuse job did not load the table again on the first engine");
    endtask

    function automatic int table_engine(int mark, int queue);
      for (int i = mark; i < table_log.size(); i++)
      if (table_log[i].queue == queue) return table_log[i].id - int'(TF_DMA_CLIENT_TABLE0);
      return -1;
    endfunction

    task automatic run(string name);
      case (name)
        "corner_bank_conflict", "corner_half_bank_conflict", "corner_crc_first",
            "corner_harq_saturation", "corner_window_edge":
        test_decode(name);
        "corner_queue_reset_mid": test_queue_reset_mid();
        "corner_table_abort": test_table_abort();
        "corner_queue_reset_load": test_queue_reset_load();
        "corner_demap_reset": test_demap_reset();
        "corner_rst_n_idle": test_rst_n(0);
        "corner_rst_n_decode": test_rst_n(1);
        "corner_soft_reset_idle": test_soft_reset(0);
        "corner_soft_reset_decode": test_soft_reset(1);
        "corner_soft_reset_status": test_soft_reset_status();
        "corner_queue_reset_idle": test_queue_reset(0);
        "corner_queue_reset_decode": test_queue_reset(1);
        "corner_decode_random": test_decode(name);
        "dr_harq_preempt": test_harq_preempt();
        "dr_single_queue": test_single_queue();
        "dr_latency_pair": test_latency_pair();
        "dr_table_early": test_table_early(1, 0);
        "dr_table_early_utilization": test_table_early(1, 1);
        "dr_table_early_qpp": test_table_early(0, 1);
        "dr_table_rewrite": test_table_rewrite();
        default: fail($sformatf("unknown test '%s'", name));
      endcase
    endtask

  endclass

  corner_c c = new;

endmodule
