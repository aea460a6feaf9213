// Decode tests and performance targets of the whole block, from job files of gen_jobs.py
module tf_tb_decode (
    input       clk,
    input       rst_n,
    input [7:0] irq
);

  import tf_tb_pkg::*;

  // Job flags, as written by gen_jobs.py
  localparam int FLAG_ABORT_OK = 'h1;
  localparam int FLAG_NO_OUTPUT = 'h2;
  localparam int FLAG_BUS_INPUT = 'h4;
  localparam int FLAG_BUS_HARQ = 'h8;
  localparam int FLAG_RESET_LOAD = 'h10;
  localparam int FLAG_RESET_DECODE = 'h20;
  localparam int FLAG_RESET_OUTPUT = 'h40;
  localparam int FLAG_BEFORE_RST = 'h80;
  localparam int FLAG_LATENCY = 'h100;
  localparam int FLAG_RESET_UNIT = 'h200;
  localparam int FLAG_BUS_EXPORT = 'h400;
  localparam int FLAG_DECERR = 'h800;
  localparam int FLAG_RESET_EXPORT = 'h1000;
  localparam int FLAG_BEAT_SHIFT = 16;

  localparam real CLOCK_MHZ = 384.0;

  // Bus activity at the AXI4 master
  typedef struct {
    logic [39:0] addr;
    int beats;
    int queue;
    int id;
  } burst_t;
  burst_t write_log[$];
  longint load_reads[8];
  longint load_beats[8];
  longint output_writes[8];
  longint unit_reads[8];  // bursts of the encoder and the demap job unit
  longint first_load_read = -1;
  longint last_load_beat = -1;
  longint last_write_response;

  always @(posedge clk) begin
    if (rst_n) begin
      if (tf_tb_top.axi_arvalid && tf_tb_top.axi_arready &&
          int'(tf_tb_top.axi_arid) == int'(TF_DMA_CLIENT_LOAD)) begin
        load_reads[tf_tb_top.axi_aruser]++;
        load_beats[tf_tb_top.axi_aruser] += int'(tf_tb_top.axi_arlen) + 1;
        if (first_load_read < 0) first_load_read = tf_tb_top.cycle;
      end
      if (tf_tb_top.axi_rvalid && tf_tb_top.axi_rready &&
          int'(tf_tb_top.axi_rid) == int'(TF_DMA_CLIENT_LOAD))
        last_load_beat = tf_tb_top.cycle;
      if (tf_tb_top.axi_arvalid && tf_tb_top.axi_arready &&
          (int'(tf_tb_top.axi_arid) == int'(TF_DMA_CLIENT_ENC) || int'(tf_tb_top.axi_arid) == 8))
        unit_reads[tf_tb_top.axi_aruser]++;
      if (tf_tb_top.axi_awvalid && tf_tb_top.axi_awready) begin
        burst_t burst;
        burst.addr  = tf_tb_top.axi_awaddr;
        burst.beats = int'(tf_tb_top.axi_awlen) + 1;
        burst.queue = int'(tf_tb_top.axi_awuser);
        burst.id    = int'(tf_tb_top.axi_awid);
        if (burst.id == int'(TF_DMA_CLIENT_ENC) || burst.id == 8) unit_reads[burst.queue]++;
        write_log.push_back(burst);
        if (burst.id == int'(TF_DMA_CLIENT_OUT)) output_writes[burst.queue]++;
      end
      if (tf_tb_top.axi_bvalid && tf_tb_top.axi_bready) last_write_response = tf_tb_top.cycle;
    end
  end

  // Bursts with their responses, and reads still open, for the export tests.
  // AXI answers the writes of one ID in AW order, so each B goes to the oldest
  // unanswered burst of its ID.
  typedef struct {
    longint at;
    longint answered;
    int id;
    int queue;
    logic [39:0] addr;
    int beats;
    logic [1:0] resp;
  } logged_write_t;
  bit log_bursts;
  logged_write_t logged_writes[$];
  int unanswered_writes[16][$];
  int open_reads[16][$];
  longint reads_started[8];
  longint writes_started[8];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < 16; id++) begin
        unanswered_writes[id].delete();
        open_reads[id].delete();
      end
    end else if (log_bursts) begin
      if (tf_tb_top.axi_awvalid && tf_tb_top.axi_awready) begin
        logged_write_t write;
        write.at = tf_tb_top.cycle;
        write.answered = -1;
        write.id = int'(tf_tb_top.axi_awid);
        write.queue = int'(tf_tb_top.axi_awuser);
        write.addr = tf_tb_top.axi_awaddr;
        write.beats = int'(tf_tb_top.axi_awlen) + 1;
        write.resp = TF_AXI_RESP_OKAY;
        unanswered_writes[write.id].push_back(logged_writes.size());
        logged_writes.push_back(write);
        writes_started[write.queue]++;
      end
      if (tf_tb_top.axi_bvalid && tf_tb_top.axi_bready) begin
        int id;
        int index;
        id = int'(tf_tb_top.axi_bid);
        if (unanswered_writes[id].size() == 0) begin
          fail($sformatf("write response of ID %0d without a burst", id));
        end else begin
          index = unanswered_writes[id].pop_front();
          logged_writes[index].answered = tf_tb_top.cycle;
          logged_writes[index].resp = tf_tb_top.axi_bresp;
        end
      end
      if (tf_tb_top.axi_arvalid && tf_tb_top.axi_arready) begin
        open_reads[tf_tb_top.axi_arid].push_back(int'(tf_tb_top.axi_aruser));
        reads_started[tf_tb_top.axi_aruser]++;
      end
      if (tf_tb_top.axi_rvalid && tf_tb_top.axi_rready && tf_tb_top.axi_rlast &&
          open_reads[tf_tb_top.axi_rid].size() != 0)
        void'(open_reads[tf_tb_top.axi_rid].pop_front());
    end
  end

  // Job file contents
  typedef struct {
    bit valid;
    logic [39:0] window_base;
    logic [39:0] window_limit;
    logic [39:0] harq_base;
    logic [39:0] harq_limit;
    logic [31:0] sched;
    logic [31:0] decode;
    logic [31:0] crc_poly;
    logic [31:0] crc_length;
    logic [31:0] crc_init;
    logic [31:0] colperm[8];
  } queue_cfg_t;

  typedef struct {
    int status;
    int half;
    int bytes[3];
    int first[3];
  } result_t;

  typedef struct {
    bit wait_only;
    int queue;
    int result;
    int flags;
    desc_t desc;
  } entry_t;

  queue_cfg_t cfg[8];
  result_t results[$];
  logic [255:0] result_beats[$];
  entry_t entries[$];
  int job_of_tag[logic [31:0]];

  function automatic logic [7:0] pattern_byte(logic [39:0] addr);
    return 8'(addr[7:0] * 8'd37 + addr[15:8] + 8'h5B);
  endfunction

  class decode_c;

    string path;
    int jobs_checked;
    int jobs_aborted;
    longint decoded_bits;
    longint queue_cycles[8];
    int queue_jobs[8];
    longint queue_half[8];
    int queue_crc_fail[8];
    int next_entry[8];
    bit stop_after_wait[8];
    longint fairness_target;
    bit before_phase;
    bit stop_posting;
    longint latency_worst;
    longint ended_at[$];
    longint engine_cycles;
    longint cycles_of[int];
    logic [31:0] checked_tags[$];

    // Job file
    function automatic bit read_beats(int fd, int count, ref logic [255:0] beats[$],
                                      input logic [39:0] poke_addr = 0, input bit poke = 0);
      string line;
      logic [255:0] beat;
      for (int n = 0; n < count; n++) begin
        if (!$fgets(line, fd) || $sscanf(line, "%h", beat) != 1) begin
          fail($sformatf("%s: short data block", path));
          return 0;
        end
        if (poke) tf_tb_top.u_mem.poke_beat(poke_addr + 40'(32 * n), beat);
        else beats.push_back(beat);
      end
      return 1;
    endfunction

    function automatic bit load(string file);
      int fd;
      string line;
      logic [63:0] v[19];
      logic [255:0] unused[$];

      path = file;
      fd   = $fopen(path, "r");
      if (fd == 0) begin
        fail($sformatf("cannot open job file '%s'", path));
        return 0;
      end

      while ($fgets(line, fd)) begin
        if (line.len() < 2) continue;
        case (line[0])
          "Q": begin
            int q;
            if ($sscanf(
                    line,
                    "Q %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                    v[0],
                    v[1],
                    v[2],
                    v[3],
                    v[4],
                    v[5],
                    v[6],
                    v[7],
                    v[8],
                    v[9],
                    v[10],
                    v[11],
                    v[12],
                    v[13],
                    v[14],
                    v[15],
                    v[16],
                    v[17]
                ) != 18) begin
              fail($sformatf("%s: bad queue line '%s'", path, line));
              return 0;
            end
            q = int'(v[0]);
            cfg[q].valid = 1;
            cfg[q].window_base = v[1];
            cfg[q].window_limit = v[2];
            cfg[q].harq_base = v[3];
            cfg[q].harq_limit = v[4];
            cfg[q].sched = v[5];
            cfg[q].decode = v[6];
            cfg[q].crc_poly = v[7];
            cfg[q].crc_length = v[8];
            cfg[q].crc_init = v[9];
            for (int n = 0; n < 8; n++) cfg[q].colperm[n] = v[10+n];
          end
          "P": begin
            if ($sscanf(line, "P %h %h", v[0], v[1]) != 2) begin
              fail($sformatf("%s: bad preload line '%s'", path, line));
              return 0;
            end
            if (!read_beats(fd, (int'(v[1]) + 31) / 32, unused, v[0], 1)) return 0;
          end
          "R": begin
            result_t r;
            if ($sscanf(line, "R %h %h %h %h %h %h", v[0], v[1], v[2], v[3], v[4], v[5]) != 6 ||
                int'(v[0]) != results.size()) begin
              fail($sformatf("%s: bad result line '%s'", path, line));
              return 0;
            end
            r.status = int'(v[1]);
            r.half   = int'(v[2]);
            for (int n = 0; n < 3; n++) begin
              r.bytes[n] = int'(v[3+n]);
              r.first[n] = result_beats.size();
              if (!read_beats(fd, (r.bytes[n] + 31) / 32, result_beats)) return 0;
            end
            results.push_back(r);
          end
          "J": begin
            entry_t e;
            if ($sscanf(
                    line,
                    "J %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                    v[0],
                    v[1],
                    v[2],
                    v[3],
                    v[4],
                    v[5],
                    v[6],
                    v[7],
                    v[8],
                    v[9],
                    v[10],
                    v[11],
                    v[12],
                    v[13],
                    v[14],
                    v[15],
                    v[16],
                    v[17],
                    v[18]
                ) != 19 || int'(v[1]) >= results.size()) begin
              fail($sformatf("%s: bad job line '%s'", path, line));
              return 0;
            end
            e.wait_only = 0;
            e.queue = int'(v[0]);
            e.result = int'(v[1]);
            e.flags = int'(v[2]);
            for (int w = 0; w < TF_DESC_WORDS; w++) set_desc_word(e.desc, w, v[3+w][31:0]);
            if (job_of_tag.exists(desc_word(e.desc, TF_DW_TAG))) begin
              fail($sformatf("%s: tag used twice", path));
              return 0;
            end
            job_of_tag[desc_word(e.desc, TF_DW_TAG)] = entries.size();
            entries.push_back(e);
          end
          "W": begin
            entry_t e;
            void'($sscanf(line, "W %h", v[0]));
            e.wait_only = 1;
            e.queue = int'(v[0]);
            entries.push_back(e);
          end
          default: begin
            fail($sformatf("%s: unknown line '%s'", path, line));
            return 0;
          end
        endcase
      end

      $fclose(fd);
      $display("job file %s: %0d entries, %0d results", path, entries.size(), results.size());
      return entries.size() != 0;
    endfunction

    // Descriptor fields used by the checks
    function automatic int field_k(desc_t desc);
      return int'(desc_word(desc, TF_DW_K) & 32'h3FFF);
    endfunction

    function automatic logic [39:0] address(desc_t desc, int lo_word);
      logic [31:0] high = desc_word(desc, lo_word + 1);
      logic [31:0] low = desc_word(desc, lo_word);
      return {high[7:0], low[31:5], 5'b0};
    endfunction

    function automatic bit word0_bit(desc_t desc, int index);
      logic [31:0] word = desc_word(desc, 0);
      return word[index];
    endfunction

    function automatic int harq_bytes(desc_t desc);
      int k = field_k(desc);
      if ({word0_bit(desc, 6), word0_bit(desc, 5)} == TF_FORMAT_NATURAL) return 3 * (k + 4);
      return circular_size(k);
    endfunction

    // Bytes written at the output address: hard decisions, coded bits or demapped LLRs
    function automatic int output_bytes(desc_t desc);
      logic [31:0] word0 = desc_word(desc, 0);
      int e = int'(desc_word(desc, TF_DW_E) & 32'hF_FFFF);
      case (word0[1:0])
        TF_OP_ENCODE: return (e + 7) / 8;
        TF_OP_DEMAP: return e;
        default: return field_k(desc) / 8;
      endcase
    endfunction

    function automatic int harq_mode(desc_t desc);
      return int'({word0_bit(desc, 12), word0_bit(desc, 11)});
    endfunction

    function automatic logic [39:0] harq_out_addr(int queue, desc_t desc);
      return cfg[queue].harq_base + 40'(desc_word(desc, TF_DW_HARQ_OUT) & 32'hFF_FFE0);
    endfunction

    function automatic logic [39:0] harq_in_addr(int queue, desc_t desc);
      return cfg[queue].harq_base + 40'(desc_word(desc, TF_DW_HARQ_IN) & 32'hFF_FFE0);
    endfunction

    // Output regions hold a known pattern before the job runs
    function automatic void fill_pattern(logic [39:0] addr, int bytes);
      for (int i = 0; i < (bytes + 31) / 32 * 32; i++)
      tf_tb_top.u_mem.poke_byte(addr + 40'(i), pattern_byte(addr + 40'(i)));
    endfunction

    function automatic void prepare(entry_t e);
      int k = field_k(e.desc);
      fill_pattern(address(e.desc, TF_DW_OUT_LO), output_bytes(e.desc));
      fill_pattern(address(e.desc, TF_DW_LLR_LO), k);
      if (harq_mode(e.desc) != TF_HARQ_NONE)
        fill_pattern(harq_out_addr(e.queue, e.desc), harq_bytes(e.desc));
    endfunction

    function automatic void compare(logic [39:0] addr, int result, int kind, string what);
      int bytes;
      int first;
      int mismatches;
      logic [7:0] expected;
      logic [7:0] got;

      bytes = results[result].bytes[kind];
      first = results[result].first[kind];
      mismatches = 0;

      for (int i = 0; i < (bytes + 31) / 32 * 32; i++) begin
        got = tf_tb_top.u_mem.peek_byte(addr + 40'(i));
        expected = (i < bytes) ? result_beats[first+i/32][8*(i%32)+:8] : pattern_byte(addr + 40'(i));
        if (got != expected) begin
          if (mismatches < 4)
            $display("  %s byte %0d at 0x%010h: got 0x%02h, expected 0x%02h%s", what, i, addr + 40'(i),
                     got, expected, i < bytes ? "" : " (past the end, must be untouched)");
          mismatches++;
        end
      end

      check(mismatches == 0, $sformatf("%s: %0d of %0d bytes differ", what, mismatches, bytes));
    endfunction

    function automatic void untouched(logic [39:0] addr, int bytes, string what);
      int changed = 0;
      for (int i = 0; i < bytes; i++)
      if (tf_tb_top.u_mem.peek_byte(addr + 40'(i)) != pattern_byte(addr + 40'(i))) changed++;
      check(changed == 0, $sformatf("%s: %0d of %0d bytes written", what, changed, bytes));
    endfunction

    function automatic void no_writes(logic [39:0] addr, int bytes, string what);
      int hits = 0;
      foreach (write_log[i])
      if (longint'(write_log[i].addr) < longint'(addr) + bytes &&
          longint'(write_log[i].addr) + 32 * write_log[i].beats > longint'(addr))
        hits++;
      check(hits == 0, $sformatf("%s: %0d write bursts issued", what, hits));
    endfunction

    // Completion checks against the model
    function automatic void check_job(int index, record_t record, longint seen);
      entry_t e;
      result_t r;
      string name;
      int k;

      e = entries[index];
      r = results[e.result];
      k = field_k(e.desc);
      name = $sformatf("queue %0d job %0d (tag %0d, K %0d)", e.queue, index, record.tag, k);

      jobs_checked++;
      checked_tags.push_back(record.tag);
      queue_jobs[e.queue]++;
      queue_cycles[e.queue] += longint'(record.cycles);
      queue_half[e.queue] += record.half_iterations;
      if (record.status == TF_STATUS_CRC_FAIL) queue_crc_fail[e.queue]++;
      if (record.status == TF_STATUS_ABORTED && (e.flags & FLAG_ABORT_OK) != 0) begin
        jobs_aborted++;
        return;
      end

      // Load reads of all queues, so the span is one job's only when it runs alone
      if ($test$plusargs("job_trace"))
        $display("%s: status %0d, %0d engine cycles, record taken in cycle %0d, load reads from cycle %0d to %0d (%0d cycles)",
                 name, record.status, record.cycles, seen, first_load_read, last_load_beat,
                 last_load_beat - first_load_read + 1);

      check_eq({name, " status"}, record.status, r.status);
      check_eq({name, " half-iterations"}, record.half_iterations, r.half);
      if (record.status != r.status) return;
      if (r.status == TF_STATUS_OK || r.status == TF_STATUS_CRC_FAIL) begin
        check(record.cycles != 0, {name, " reports 0 engine cycles"});
        decoded_bits += k;
        engine_cycles += longint'(record.cycles);
        cycles_of[index] = longint'(record.cycles);
        ended_at.push_back(seen);
        compare(address(e.desc, TF_DW_OUT_LO), e.result, 0, {name, " hard decisions"});
        if (word0_bit(e.desc, TF_D0_EXPORT_BIT)) compare(address(e.desc, TF_DW_LLR_LO), e.result, 1, {name, " LLR export"});
        else untouched(address(e.desc, TF_DW_LLR_LO), k, {name, " LLR area without export"});
        if (harq_mode(e.desc) != TF_HARQ_NONE)
          compare(harq_out_addr(e.queue, e.desc), e.result, 2, {name, " HARQ output"});
      end else if ((e.flags & FLAG_NO_OUTPUT) != 0) begin
        no_writes(address(e.desc, TF_DW_OUT_LO), output_bytes(e.desc), {name, " output area"});
        no_writes(address(e.desc, TF_DW_LLR_LO), k, {name, " LLR area"});
        untouched(address(e.desc, TF_DW_OUT_LO), output_bytes(e.desc), {name, " output area"});
        untouched(address(e.desc, TF_DW_LLR_LO), k, {name, " LLR area"});
        if (harq_mode(e.desc) != TF_HARQ_NONE) begin
          no_writes(harq_out_addr(e.queue, e.desc), harq_bytes(e.desc), {name, " HARQ output area"});
          untouched(harq_out_addr(e.queue, e.desc), harq_bytes(e.desc), {name, " HARQ output area"});
        end
      end
    endfunction

    function automatic void check_taken();
      record_t record;
      longint seen;
      while (u_host.taken.size() != 0) begin
        record = u_host.taken.pop_front();
        seen = u_host.taken_at.pop_front();
        if (job_of_tag.exists(record.tag)) check_job(job_of_tag[record.tag], record, seen);
      end
    endfunction

    // Queue setup from the job file
    task automatic setup(int queue);
      u_host.h.program_window(queue, cfg[queue].window_base, cfg[queue].window_limit,
                              cfg[queue].harq_base, cfg[queue].harq_limit);
      u_host.h.program_rings(queue, u_host.layout_desc_ring(queue), 5, u_host.layout_cpl_ring(queue
                             ), 6);

      u_host.h.set_irq_enable(queue, 3'b111);
      u_host.h.reg_write(priv_queue_reg(queue, TF_PQ_SCHED), cfg[queue].sched);
      u_host.h.reg_write(priv_queue_reg(queue, TF_PQ_DECODE), cfg[queue].decode);
      u_host.h.reg_write(priv_queue_reg(queue, TF_PQ_CRC_POLY), cfg[queue].crc_poly);
      u_host.h.reg_write(priv_queue_reg(queue, TF_PQ_CRC_LENGTH), cfg[queue].crc_length);
      u_host.h.reg_write(priv_queue_reg(queue, TF_PQ_CRC_INIT), cfg[queue].crc_init);

      if ($test$plusargs("crc_readback")) begin
        u_host.h.reg_expect(priv_queue_reg(queue, TF_PQ_CRC_POLY),
                            cfg[queue].crc_poly & 32'hFF_FFFF, $sformatf(
                            "queue %0d CRC_POLY read-back", queue));
        u_host.h.reg_expect(priv_queue_reg(queue, TF_PQ_CRC_LENGTH),
                            cfg[queue].crc_length & 32'h1F, $sformatf(
                            "queue %0d CRC_LENGTH read-back", queue));
        u_host.h.reg_expect(priv_queue_reg(queue, TF_PQ_CRC_INIT),
                            cfg[queue].crc_init & 32'hFF_FFFF, $sformatf(
                            "queue %0d CRC_INIT read-back", queue));
      end

      for (int n = 0; n < 8; n++)
      u_host.h.reg_write(priv_queue_reg(queue, TF_PQ_COLPERM + 8'(4 * n)), cfg[queue].colperm[n]);
      u_host.h.enable_queue(queue);
    endtask

    task automatic finish_queue(int queue);
      u_host.h.doorbell(queue);
      u_host.h.wait_completions(queue, 4_000_000);
      check_taken();
    endtask

    // Reset of a queue at a chosen point of one of its jobs
    task automatic reset_during(entry_t e);
      int queue = e.queue;
      string point;
      longint start;
      logic [31:0] status;

      start = tf_tb_top.cycle;
      if ((e.flags & FLAG_RESET_LOAD) != 0) begin
        point = "while it loads";
        wait (load_reads[queue] != 0 || tf_tb_top.cycle > start + 200000);
        u_host.h.wait_cycles(random_range(0, 40));
      end else if ((e.flags & FLAG_RESET_DECODE) != 0) begin
        point = "while it decodes";
        wait (load_beats[queue] * 32 >= longint'(desc_word(e.desc, TF_DW_E)) ||
              tf_tb_top.cycle > start + 200000);
        u_host.h.wait_cycles(random_range(2000, 4000));
        check_eq("output writes of the job before its reset", output_writes[queue], 0);
      end else if ((e.flags & FLAG_RESET_UNIT) != 0) begin
        point = "while its encode or demap job runs";
        unit_reads[queue] = 0;
        wait (unit_reads[queue] != 0 || tf_tb_top.cycle > start + 200000);
        u_host.h.wait_cycles(random_range(20, 400));
      end else begin
        point = "while its output is written";
        wait (output_writes[queue] != 0 || tf_tb_top.cycle > start + 400000);
      end

      $display("[%0d] queue %0d reset %s", tf_tb_top.cycle, queue, point);
      check(tf_tb_top.cycle <= start + 200000, $sformatf("queue %0d never reached the point %s",
                                                          queue, point));

      u_host.h.queue_reset(queue);
      check_taken();
      load_reads[queue] = 0;
      load_beats[queue] = 0;
      output_writes[queue] = 0;
      unit_reads[queue] = 0;
      u_host.h.enable_queue(queue);
    endtask

    // latency-class job against busy engines
    task automatic latency_job(entry_t e);
      longint doorbell;
      longint ended;
      longint loads;
      logic [31:0] status;
      longint start;

      start = tf_tb_top.cycle;
      do begin
        loads = 0;
        for (int q = 0; q < 8; q++) if (q != e.queue) loads += load_beats[q];
        u_host.h.wait_cycles(100);
      end while (loads * 32 < 8 * 3 * 6144 && !stop_posting && tf_tb_top.cycle < start + 400000);
      if (loads * 32 < 8 * 3 * 6144 && !stop_posting)
        fail($sformatf("other queues loaded %0d bytes in 400000 cycles before the latency job, %0d awaited",
                       loads * 32, 8 * 3 * 6144));

      u_host.h.wait_cycles(random_range(1000, 4000));
      u_host.h.reg_read(tenant_reg(e.queue, TF_TQ_IRQ_STATUS), status);
      if (status != 0) u_host.h.reg_write(tenant_reg(e.queue, TF_TQ_IRQ_STATUS), status);

      doorbell = tf_tb_top.cycle;
      u_host.h.doorbell(e.queue);
      wait (irq[e.queue] || tf_tb_top.cycle > doorbell + 200000);

      ended = tf_tb_top.cycle;
      for (int q = 0; q < 8; q++)
      if (q != e.queue && cfg[q].valid)
        check(u_host.h.outstanding(q) != 0, $sformatf(
              "queue %0d ran out of work before the latency job ended, so engines may have idled", q));
      $display("latency: K = %0d job of queue %0d completed %0d cycles after its doorbell (target 16000)",
               field_k(e.desc), e.queue, ended - doorbell);
      check(ended - doorbell <= 16000, $sformatf(
            "latency-class job took %0d cycles from doorbell to completion, target 16000",
            ended - doorbell));
      if (ended - doorbell > latency_worst) latency_worst = ended - doorbell;
    endtask

    // Posts one queue's jobs in file order, with its waits, resets and injected errors
    task automatic run_queue(int queue);
      int taken;
      for (int i = next_entry[queue]; i < entries.size(); i++) begin
        entry_t e = entries[i];
        if (e.queue != queue) continue;
        if (stop_posting) break;
        if (e.wait_only) begin
          finish_queue(queue);
          tf_tb_top.u_mem.clear_errors();
          if (stop_after_wait[queue]) begin
            next_entry[queue] = i + 1;
            return;
          end
          continue;
        end

        if (((e.flags & FLAG_BEFORE_RST) != 0) != before_phase) continue;
        prepare(e);
        if ((e.flags & FLAG_BUS_INPUT) != 0)
          tf_tb_top.u_mem.add_error(address(e.desc, TF_DW_IN_LO) + 40'(32 * 20), address(
                                    e.desc, TF_DW_IN_LO) + 40'(32 * 21), TF_AXI_RESP_SLVERR);
        if ((e.flags & FLAG_BUS_HARQ) != 0)
          tf_tb_top.u_mem.add_error(harq_in_addr(queue, e.desc) + 40'(32 * 5), harq_in_addr(
                                    queue, e.desc) + 40'(32 * 6), TF_AXI_RESP_SLVERR);

        u_host.h.post(queue, e.desc, status_bit(results[e.result].status) |
                      (((e.flags & FLAG_ABORT_OK) != 0) ? status_bit(TF_STATUS_ABORTED) : 0),
                      before_phase);

        if ((e.flags & FLAG_LATENCY) != 0) latency_job(e);
        else if (random_percent(60) || e.flags != 0) u_host.h.doorbell(queue);
        if ((e.flags & (FLAG_RESET_LOAD | FLAG_RESET_DECODE | FLAG_RESET_OUTPUT | FLAG_RESET_UNIT)) != 0)
          reset_during(e);

        if (random_percent(30)) u_host.h.collect(queue, taken);
        check_taken();
      end

      if (!stop_posting && !before_phase) finish_queue(queue);
    endtask

    // Every queue of the job file, with SCHED read back after its setup on request
    task automatic run_all(bit sched_readback = 0);
      for (int q = 0; q < 8; q++) begin
        if (!cfg[q].valid) continue;
        setup(q);
        if (sched_readback)
          u_host.h.reg_expect(priv_queue_reg(q, TF_PQ_SCHED), cfg[q].sched & 32'h0001_0FFF,
                              $sformatf("queue %0d SCHED read-back", q));
      end
      for (int q = 0; q < 8; q++) begin
        if (!cfg[q].valid) continue;
        fork
          automatic int queue = q;
          run_queue(queue);
        join_none
      end
      wait fork;
      check_taken();
    endtask

    function automatic void memory(int latency_min, int latency_max, int stall_percent);
      tf_tb_top.u_mem.latency_min = latency_min;
      tf_tb_top.u_mem.latency_max = latency_max;
      tf_tb_top.u_mem.fixed_latency = (latency_min == latency_max) ? latency_min : 0;
      tf_tb_top.u_mem.aw_stall_percent = stall_percent;
      tf_tb_top.u_mem.w_stall_percent = stall_percent;
      tf_tb_top.u_mem.b_stall_percent = stall_percent;
      tf_tb_top.u_mem.ar_stall_percent = stall_percent;
      tf_tb_top.u_mem.r_stall_percent = stall_percent;
      tf_tb_top.u_mem.w_first_percent = stall_percent;
    endfunction

    function automatic longint total(longint counts[8]);
      longint sum = 0;
      foreach (counts[q]) sum += counts[q];
      return sum;
    endfunction

    // Tests
    task automatic test_global_reset();
      logic [31:0] status;
      longint start;
      before_phase = 1;
      for (int q = 0; q < 8; q++) begin
        if (!cfg[q].valid) continue;
        foreach (entries[i])
        if (entries[i].queue == q && (entries[i].flags & FLAG_BEFORE_RST) != 0) begin
          setup(q);
          fork
            automatic int queue = q;
            run_queue(queue);
          join_none
          break;
        end
      end
      wait fork;
      for (int q = 0; q < 8; q++) if (cfg[q].valid) u_host.h.doorbell(q);

      // rst_n with load reads outstanding and decoding under way
      start = tf_tb_top.cycle;
      wait (first_load_read >= 0 || tf_tb_top.cycle > start + 200000);
      if (first_load_read < 0) fail("no load read within 200000 cycles of the doorbells");
      u_host.h.wait_cycles(random_range(500, 3000));
      $display("[%0d] rst_n with %0d load reads and %0d output bursts issued", tf_tb_top.cycle,
               total(load_reads), total(output_writes));
      tf_tb_top.assert_reset();
      u_host.forget_all();
      repeat (random_range(2, 10)) @(posedge clk);
      tf_tb_top.release_reset();
      repeat (3) @(posedge clk);
      for (int q = 0; q < 8; q++) begin
        u_host.h.reg_expect(tenant_reg(q, TF_TQ_STATUS), 32'h10, $sformatf(
                            "queue %0d QSTATUS after rst_n", q));
        u_host.h.reg_expect(tenant_reg(q, TF_TQ_DESC_HEAD), 0, $sformatf(
                            "queue %0d DESC_HEAD after rst_n", q));
      end

      // new jobs decode correctly
      before_phase = 0;
      for (int q = 0; q < 8; q++) begin
        bit after = 0;
        foreach (entries[i])
        if (entries[i].queue == q && !entries[i].wait_only && (entries[i].flags & FLAG_BEFORE_RST) == 0)
          after = 1;
        cfg[q].valid = after;
      end
      run_all();
    endtask

    // Decoded information bits from the first doorbell to the write response
    // of the last completion record, at 384 MHz. The run needs at least 64
    // jobs (16 per engine). The fill at the start and the drain at the end
    // count against the rate, so a shorter run gives a lower figure.
    // top_throughput has the radix-4 target, the variants with LLR export and
    // with HARQ combining have targets of their own, and the one with a new
    // QPP pair on every job reports its rate only.
    localparam real THROUGHPUT_TARGET = 1600.0;
    localparam real EXPORT_TARGET = 1600.0;
    localparam real HARQ_TARGET = 1400.0;

    task automatic test_throughput(string name);
      longint cycles;
      real rate;
      bit target;
      real floor;
      run_all();

      target = 1;
      case (name)
        "top_throughput": floor = THROUGHPUT_TARGET;
        "top_throughput_export": floor = EXPORT_TARGET;
        "top_throughput_harq": floor = HARQ_TARGET;
        default: target = 0;
      endcase
      cycles = last_write_response - tf_tb_top.u_corner.first_doorbell;
      rate   = real'(decoded_bits) * CLOCK_MHZ / real'(cycles);
      $display("throughput: %0d jobs, %0d decoded bits in %0d cycles from the first doorbell to the last completion = %.1f Mb/s at %.0f MHz (%s)",
               jobs_checked, decoded_bits, cycles, rate, CLOCK_MHZ,
               target ? $sformatf("target %.0f", floor) : "reported, no target");
      if (jobs_checked > 8)
        $display("throughput: %0d engine cycles per job on average, so %.1f Mb/s with four engines decoding back to back (for information)",
                 engine_cycles / jobs_checked, 4.0 * real'(decoded_bits / jobs_checked) * CLOCK_MHZ * real'(jobs_checked) / real'(engine_cycles));

      check(jobs_checked == job_of_tag.size(), "throughput: not every job completed");
      check(jobs_checked >= 64, $sformatf("throughput: %0d jobs, the run needs at least 64",
                                           jobs_checked));
      if (name == "top_throughput_pair_change") check_pair_changes();
      if (target)
        check(rate >= floor, $sformatf("throughput %.1f Mb/s below the %.0f Mb/s target", rate,
                                       floor));
    endtask

    // Every job that starts on an engine has another (K, f1, f2) than the job
    // before it there, so each one builds its position table
    function automatic void check_pair_changes();
      logic [63:0] last_triple[4];
      bit seen[4];
      int started;
      int repeats;
      sch_dispatch_t runs[$];

      foreach (sch_dispatches[i]) if (sch_dispatches[i].started >= 0) runs.push_back(sch_dispatches[i]);
      runs.sort(dispatch) with (dispatch.started);
      started = 0;
      repeats = 0;
      foreach (runs[i]) begin
        desc_t desc;
        logic [63:0] triple;
        desc = runs[i].word[TF_JOB_DESC_LSB+:TF_DESC_WIDTH];
        triple = {desc_word(desc, TF_DW_K) & 32'h3FFF, desc_word(desc, TF_DW_QPP)};
        if (seen[runs[i].engine] && triple == last_triple[runs[i].engine]) begin
          repeats++;
          fail($sformatf("engine %0d started job %08h at cycle %0d with the (K, f1, f2) of its previous job",
                         runs[i].engine, job_tag(runs[i].word), runs[i].started));
        end
        seen[runs[i].engine] = 1;
        last_triple[runs[i].engine] = triple;
        started++;
      end
      $display("pair change: %0d jobs started, %0d with the (K, f1, f2) of the previous job on their engine",
               started, repeats);
      check_eq("jobs started on the engines", started, job_of_tag.size());
    endfunction

    task automatic test_fairness();
      int weights[8];
      int weight_sum;
      longint total;
      longint measured[8];
      longint occupied[8];
      int counted;
      longint counted_at;
      bit fair;
      int target_jobs;

      if (!$value$plusargs("fairness_jobs=%d", target_jobs)) target_jobs = 100;
      for (int q = 0; q < 8; q++) setup(q);
      fork
        for (int q = 0; q < 8; q++) begin
          fork
            automatic int queue = q;
            run_queue(queue);
          join_none
        end
        begin
          wait (jobs_checked >= target_jobs);
          measured = queue_cycles;
          counted = checked_tags.size();
          counted_at = tf_tb_top.cycle;
          stop_posting = 1;
          for (int q = 0; q < 8; q++)
          check(u_host.h.outstanding_any(q) != 0, $sformatf(
                "queue %0d ran out of jobs before %0d completions, so it was not backlogged", q, target_jobs));
        end
      join
      wait fork;
      for (int q = 0; q < 8; q++) u_host.h.queue_reset(q);
      check_taken();

      weight_sum = 0;
      total = 0;
      for (int q = 0; q < 8; q++) begin
        weights[q] = int'(cfg[q].sched[7:0]);
        weight_sum += weights[q];
        total += measured[q];
      end

      fair = 1;
      $display("fairness over the first %0d completions, %0d engine cycles:", target_jobs, total);
      if ($test$plusargs("fairness_lag")) begin
        fairness_lag(weights, measured, "engine cycles");
        if ($test$plusargs("fairness_occupancy")) begin
          occupancy(counted, counted_at, occupied);
          fairness_lag(weights, occupied, "occupied engine cycles");
        end
        return;
      end
      for (int q = 0; q < 8; q++) begin
        real share;
        real expected;
        real deviation;

        share = real'(measured[q]) / real'(total);
        expected = real'(weights[q]) / real'(weight_sum);
        deviation = (share - expected) / expected * 100.0;
        $display("  queue %0d weight %0d: %0d engine cycles, share %.2f%%, weight share %.2f%%, deviation %.1f%%",
                 q, weights[q], measured[q], 100.0 * share, 100.0 * expected, deviation);

        check(deviation <= 5.0 && deviation >= -5.0, $sformatf(
              "queue %0d engine-cycle share %.2f%% is %.1f%% off its weight share %.2f%%", q,
              100.0 * share, deviation, 100.0 * expected));
      end
    endtask

    // Lag bound of a short run. Every queue's lag lies between -lag_floor
    // and its ceiling, and its lead over its weight share of the total
    // follows from the lags of all queues. Charges and job cycles come from
    // the cycle model, and a job that runs over its charge is corrected by the
    // difference.
    function automatic void fairness_lag(int weights[8], longint measured[8], string what,
                                         bit window = 0, int partial = -1);
      localparam int QUANTUM = 64;
      localparam int COMPLETION_PATH = 12;
      int weight_sum;
      int caps[8];
      int cap_max;
      longint largest_charge;
      longint largest_job;
      longint largest_overrun;
      longint lag_floor;
      longint ceiling[8];
      longint total;

      total = 0;
      foreach (measured[q]) total += measured[q];
      weight_sum = 0;
      cap_max = 0;
      for (int q = 0; q < 8; q++) begin
        if (!cfg[q].valid) continue;
        weight_sum += weights[q];
        caps[q] = int'(cfg[q].sched[11:8]) == 0 ? 1 : int'(cfg[q].sched[11:8]);
        if (caps[q] > cap_max) cap_max = caps[q];
      end

      largest_charge = 0;
      largest_job = 0;
      largest_overrun = 0;
      foreach (entries[i]) begin
        int k;
        int iterations;
        int halves;
        longint charge;
        longint cycles;
        logic [31:0] word0;
        if (entries[i].wait_only) continue;
        k = field_k(entries[i].desc);
        word0 = desc_word(entries[i].desc, 0);
        iterations = int'(cfg[entries[i].queue].decode[3:0]) == 0 ? 1 :
            int'(cfg[entries[i].queue].decode[3:0]);
        if (word0[19:16] != 0 && int'(word0[19:16]) < iterations) iterations = int'(word0[19:16]);
        halves = 2 * iterations;
        charge = decode_charge(k, halves, paced_job(entries[i].desc), HALF_ITER_COST_RESET);
        cycles = decode_cycles(k, halves, paced_job(entries[i].desc));
        if (charge > largest_charge) largest_charge = charge;
        if (cycles > largest_job) largest_job = cycles;
        if (cycles - charge > largest_overrun) largest_overrun = cycles - charge;
      end

      lag_floor = largest_charge + longint'(cap_max + 2) * largest_overrun;
      for (int q = 0; q < 8; q++) begin
        longint refill;
        refill = longint'(weights[q]) * QUANTUM;
        ceiling[q] = (refill > lag_floor ? refill : lag_floor) + longint'(caps[q] + COMPLETION_PATH) * largest_job;
      end
      $display("lag bound on %s, %0d in all", what, total);
      $display("  largest charge %0d, largest job %0d engine cycles, largest overrun %0d, lag floor %0d",
               largest_charge, largest_job, largest_overrun, lag_floor);
      // Over a span that starts after the first cycle each lag can move by
      // its whole range, from -lag_floor to its ceiling. A queue that is not
      // always backlogged misses refills, so only its lead above its share is
      // bounded, and only the other queues' shortfall.
      for (int q = 0; q < 8; q++) begin
        real share;
        real lead;
        real high;
        real low;

        if (!cfg[q].valid) continue;
        share = real'(weights[q]) / real'(weight_sum);
        lead = real'(measured[q]) - share * real'(total);
        if (window) begin
          high = (1.0 - share) * real'(ceiling[q] + lag_floor);
          for (int other = 0; other < 8; other++)
          if (other != q && cfg[other].valid) high += share * real'(ceiling[other] + lag_floor);
          low = -high;
        end else begin
          high = (1.0 - share) * real'(lag_floor);
          low = -(1.0 - share) * real'(ceiling[q]);
          for (int other = 0; other < 8; other++) begin
            if (other == q || !cfg[other].valid) continue;
            high += share * real'(ceiling[other]);
            low -= share * real'(lag_floor);
          end
        end
        $display("  queue %0d weight %0d: %0d %s, share %.2f%% against %.2f%%, %.0f off its weight share, bound %.0f to %.0f (%.1f%% to %.1f%%)",
                 q, weights[q], measured[q], what, 100.0 * real'(measured[q]) / real'(total),
                 100.0 * share, lead, low, high, 100.0 * low / (share * real'(total)),
                 100.0 * high / (share * real'(total)));
        if (partial >= 0 && q == partial) low = lead;
        else if (partial >= 0) high = lead;
        check(lead >= low && lead <= high, $sformatf(
              "queue %0d %s %0d are %.0f off its weight share, outside %.0f to %.0f", q, what,
              measured[q], lead, low, high));
      end
    endfunction

    // Engine cycles from..to held by the jobs of each queue, from the logs of
    // tf_tb_sch_mon and tf_tb_out_mon. Each cycle in which an engine holds a
    // job goes to the oldest job it holds. A job is held from its dispatch to
    // the release of its result buffer (the take of its end when it has no
    // results), or to its cancel. A job with no end at tf_out is held until
    // its slot empties, and one still held at the end of the span until then.
    // Ends are matched to dispatches by tag and engine, so the order of the
    // ends of one engine does not matter.
    function automatic longint engine_occupancy(longint from, longint to, ref longint occupied[8]);
      longint held_to[int];
      int dispatches_of[logic [31:0]][$];
      longint idle;

      foreach (occupied[q]) occupied[q] = 0;
      foreach (sch_preemptions[i])
      if (sch_preemptions[i].displaced >= 0)
        held_to[sch_preemptions[i].displaced] = sch_preemptions[i].at;
      foreach (sch_dispatches[i])
      if (!held_to.exists(i)) dispatches_of[job_tag(sch_dispatches[i].word)].push_back(i);

      foreach (out_ends[i]) begin
        logic [31:0] tag;
        int match;
        tag = job_tag(out_ends[i].word);
        match = -1;
        if (dispatches_of.exists(tag))
          foreach (dispatches_of[tag][n]) begin
            int index = dispatches_of[tag][n];
            if (sch_dispatches[index].engine == out_ends[i].engine &&
                sch_dispatches[index].at <= out_ends[i].taken && !held_to.exists(index))
              match = index;
          end
        if (match < 0) begin
          fail($sformatf("engine %0d ended job %08h at cycle %0d without a dispatch",
                         out_ends[i].engine, tag, out_ends[i].taken));
          continue;
        end
        held_to[match] = out_ends[i].ended < 0 ? to : out_ends[i].ended;
      end

      idle = 0;
      for (int engine = 0; engine < 4; engine++) begin
        bit counted[];
        counted = new[to - from];
        foreach (sch_dispatches[i]) begin
          longint first;
          longint last;
          if (sch_dispatches[i].engine != engine) continue;
          first = sch_dispatches[i].at > from ? sch_dispatches[i].at : from;
          if (held_to.exists(i)) last = held_to[i];
          else last = sch_dispatches[i].freed >= 0 ? sch_dispatches[i].freed : to;
          if (last > to) last = to;
          for (longint at = first; at < last; at++) begin
            if (counted[at-from]) continue;
            counted[at-from] = 1;
            occupied[job_queue(sch_dispatches[i].word)]++;
          end
        end
        foreach (counted[c]) if (!counted[c]) idle++;
      end
      return idle;
    endfunction

    // Lag bound of a short run with each queue's own largest charge M, largest
    // job J and shortfall u, as the derivation allows
    function automatic void queue_lag(int weights[8], longint measured[8], string what,
                                      longint charge[8], longint job[8], longint overrun[8]);
      localparam int QUANTUM = 64;
      localparam int COMPLETION_PATH = 12;
      int weight_sum;
      int caps[8];
      longint floor_of[8];
      longint ceiling[8];
      longint total;

      total = 0;
      weight_sum = 0;
      for (int q = 0; q < 8; q++) begin
        longint refill;
        if (!cfg[q].valid) continue;
        total += measured[q];
        weight_sum += weights[q];
        caps[q] = int'(cfg[q].sched[11:8]) == 0 ? 1 : int'(cfg[q].sched[11:8]);
        floor_of[q] = charge[q] + longint'(caps[q] + 2) * overrun[q];
        refill = longint'(weights[q]) * QUANTUM;
        ceiling[q] = (refill > floor_of[q] ? refill : floor_of[q]) +
            longint'(caps[q] + COMPLETION_PATH) * job[q];
      end
      $display("lag bound on %s, %0d in all", what, total);
      for (int q = 0; q < 8; q++) begin
        real share;
        real lead;
        real high;
        real low;
        if (!cfg[q].valid) continue;
        share = real'(weights[q]) / real'(weight_sum);
        lead = real'(measured[q]) - share * real'(total);
        high = (1.0 - share) * real'(floor_of[q]);
        low = -(1.0 - share) * real'(ceiling[q]);
        for (int other = 0; other < 8; other++) begin
          if (other == q || !cfg[other].valid) continue;
          high += share * real'(ceiling[other]);
          low -= share * real'(floor_of[other]);
        end
        $display("  queue %0d weight %0d: %0d %s, share %.2f%% against %.2f%%, %.0f off its weight share, bound %.0f to %.0f (M %0d, J %0d, u %0d)",
                 q, weights[q], measured[q], what, 100.0 * real'(measured[q]) / real'(total),
                 100.0 * share, lead, low, high, charge[q], job[q], overrun[q]);
        check(lead >= low && lead <= high, $sformatf(
              "queue %0d %s %0d are %.0f off its weight share, outside %.0f to %.0f", q, what,
              measured[q], lead, low, high));
      end
    endfunction

    // A queue of K = 40 jobs with E = 2^20 - 1 beside seven queues of the
    // fairness runs. A decode job from a circular buffer is charged at least
    // its load-path estimate ceil(E / 16) + LOAD_PATH_FIXED, and the heavy
    // queue's service is the time it holds the load path, seen at the command
    // port of tf_rr. Its correction compares the charge with engine cycles, so
    // it may hold the load path up to the clamp longer than it is charged for.
    // The service of the other queues is the engine cycles of their records.
    // Every queue must stay within its lag bound once the other queues have
    // completed +heavy_completions jobs, and they must get there within
    // +heavy_cycles cycles.
    localparam int HEAVY_QUEUE = 0;
    localparam longint LOAD_PATH_FIXED = 256;
    localparam longint CLAMP_RESET = 4096;

    task automatic test_heavy_load();
      int target;
      longint budget;
      longint stopped;
      int ordinary;
      int heavy_dispatches;
      longint measured[8];
      longint charge[8];
      longint job[8];
      longint overrun[8];
      int weights[8];
      bit reached;

      if (!$value$plusargs("heavy_completions=%d", target)) target = 200;
      if (!$value$plusargs("heavy_cycles=%d", budget)) budget = 400000;
      for (int q = 0; q < 8; q++) if (cfg[q].valid) setup(q);
      fork
        for (int q = 0; q < 8; q++) begin
          if (!cfg[q].valid) continue;
          fork
            automatic int queue = q;
            run_queue(queue);
          join_none
        end
        begin
          wait (jobs_checked - queue_jobs[HEAVY_QUEUE] >= target || tf_tb_top.cycle >= budget);
          stopped = tf_tb_top.cycle;
          ordinary = jobs_checked - queue_jobs[HEAVY_QUEUE];
          measured = queue_cycles;
          stop_posting = 1;
        end
      join

      // load path held by the heavy queue, a fill still running counted to now
      measured[HEAVY_QUEUE] = 0;
      heavy_dispatches = 0;
      foreach (sch_dispatches[i]) begin
        if (job_queue(sch_dispatches[i].word) != HEAVY_QUEUE) continue;
        heavy_dispatches++;
        measured[HEAVY_QUEUE] += (sch_dispatches[i].filled >= 0 ? sch_dispatches[i].filled :
                                  stopped) - sch_dispatches[i].at;
      end
      reached = ordinary >= target;
      $display("heavy load: %0d completions of the other queues in %0d cycles, %0d dispatches of the heavy queue holding the load path %0d cycles (%.1f%% of the run)",
               ordinary, stopped, heavy_dispatches, measured[HEAVY_QUEUE],
               100.0 * real'(measured[HEAVY_QUEUE]) / real'(stopped));
      check(reached, $sformatf(
            "the other queues completed %0d jobs in %0d cycles, %0d expected within that", ordinary,
            budget, target));

      // model of each queue's charges
      for (int q = 0; q < 8; q++) begin
        charge[q] = 0;
        job[q] = 0;
        overrun[q] = 0;
        weights[q] = int'(cfg[q].sched[7:0]);
      end
      foreach (entries[i]) begin
        int q;
        int k;
        int halves;
        longint estimate;
        longint cycles;
        longint shortfall;
        longint load;
        if (entries[i].wait_only) continue;
        q = entries[i].queue;
        k = field_k(entries[i].desc);
        halves = 2 * int'(cfg[q].decode[3:0]);
        estimate = decode_charge(k, halves, paced_job(entries[i].desc), HALF_ITER_COST_RESET);
        cycles = decode_cycles(k, halves, paced_job(entries[i].desc));
        load = (longint'(desc_word(entries[i].desc, TF_DW_E) & 32'hF_FFFF) + 15) / 16 +
            LOAD_PATH_FIXED;
        if (int'(desc_word(entries[i].desc, 0) >> TF_D0_FORMAT_LSB) % 4 != TF_FORMAT_NATURAL &&
            load > estimate)
          estimate = load;
        shortfall = cycles - estimate;
        if (q == HEAVY_QUEUE) begin
          cycles = load;
          shortfall = cycles - estimate + CLAMP_RESET;
        end
        if (estimate > charge[q]) charge[q] = estimate;
        if (cycles > job[q]) job[q] = cycles;
        if (shortfall > overrun[q]) overrun[q] = shortfall;
      end
      queue_lag(weights, measured, "service (load path of the heavy queue, engine cycles of the others)",
                charge, job, overrun);

      // a starved run ends here, with its figures
      if (!reached) begin
        u_host.forget_all();
        tf_tb_top.finish_test("the other queues were starved of the load path");
      end
      wait fork;
      for (int q = 0; q < 8; q++) if (cfg[q].valid) u_host.h.queue_reset(q);
      check_taken();
    endtask

    // Weights of 0 and a DRR_QUANTUM of 0 (+drr_quantum) read back as written,
    // and every job completes
    task automatic test_drr_zero();
      int quantum;
      if ($value$plusargs("drr_quantum=%d", quantum)) begin
        u_host.h.reg_write(TF_REG_DRR_QUANTUM, 32'(quantum));
        u_host.h.reg_expect(TF_REG_DRR_QUANTUM, 32'(quantum), "DRR_QUANTUM read-back");
      end
      run_all(1);
      check_eq("jobs completed", jobs_checked, job_of_tag.size());
    endtask

    // Queue 0 takes jobs until one of them has decoded and begun to write its
    // output, and is then reset and enabled again, over and over
    task automatic reset_after_decode(int queue, ref int resets);
      int next;
      next = 0;
      while (!stop_posting) begin
        int posted = 0;
        while (posted < 10 && next < entries.size()) begin
          entry_t e = entries[next];
          next++;
          if (e.wait_only || e.queue != queue) continue;
          prepare(e);
          u_host.h.post(queue, e.desc, status_bit(results[e.result].status) |
                        status_bit(TF_STATUS_ABORTED));
          posted++;
        end
        if (posted == 0) begin
          fail($sformatf("the job file ran out of jobs for queue %0d", queue));
          return;
        end
        output_writes[queue] = 0;
        u_host.h.doorbell(queue);
        wait (output_writes[queue] != 0 || stop_posting);
        if (stop_posting) return;
        u_host.h.queue_reset(queue);
        resets++;
        check_taken();
        output_writes[queue] = 0;
        u_host.h.enable_queue(queue);
      end
    endtask

    // A weight-1 tenant whose jobs hold their engines and then fail, beside a
    // weight-8 queue. Its jobs end WINDOW at their first output write, or with
    // +fairness_reset its queue is reset each time one of them has decoded.
    // Engine time is taken from the occupancy of the engines, once from the
    // first cycle and once after the warm-up, each against its lag bound.
    task automatic test_failing_tenant();
      longint warmup;
      longint horizon;
      longint idle;
      bit resets;
      int reset_count;
      int weights[8];
      longint from_start[8];
      longint after_warmup[8];

      if (!$value$plusargs("fairness_warmup=%d", warmup)) warmup = 5000;
      if (!$value$plusargs("fairness_horizon=%d", horizon)) horizon = 20000;
      resets = $test$plusargs("fairness_reset");
      reset_count = 0;
      for (int q = 0; q < 8; q++) if (cfg[q].valid) setup(q);
      fork
        for (int q = 0; q < 8; q++) begin
          if (!cfg[q].valid) continue;
          fork
            automatic int queue = q;
            if (resets && queue == 0) reset_after_decode(queue, reset_count);
            else run_queue(queue);
          join_none
        end
        begin
          wait (tf_tb_top.cycle >= horizon);
          stop_posting = 1;
          for (int q = 0; q < 8; q++)
          if (cfg[q].valid && !(resets && q == 0))
            check(u_host.h.outstanding_any(q) != 0, $sformatf(
                  "queue %0d ran out of jobs before cycle %0d, so it was not backlogged", q,
                  horizon));
        end
      join
      wait fork;
      for (int q = 0; q < 8; q++) if (cfg[q].valid) u_host.h.queue_reset(q);
      check_taken();

      for (int q = 0; q < 8; q++) weights[q] = int'(cfg[q].sched[7:0]);
      if (resets) begin
        $display("failing tenant: queue 0 reset %0d times after a job had decoded", reset_count);
        check(reset_count >= 2, "queue 0 was reset fewer than twice");
      end
      idle = engine_occupancy(0, horizon, from_start);
      $display("failing tenant: engine occupancy from cycle 0 to %0d, %0d engine cycles idle",
               horizon, idle);
      fairness_lag(weights, from_start, "occupied engine cycles", 0, resets ? 0 : -1);
      idle = engine_occupancy(warmup, horizon, after_warmup);
      $display("failing tenant: engine occupancy from cycle %0d to %0d, %0d engine cycles idle",
               warmup, horizon, idle);
      fairness_lag(weights, after_warmup, "occupied engine cycles", 1, resets ? 0 : -1);
    endtask

    // Engine cycles held by the first counted completions, from the logs of
    // tf_tb_sch_mon and tf_tb_out_mon. Each cycle in which an engine holds a
    // job goes to the oldest job it holds, so a job is counted from its
    // dispatch, or from the end of the job before it on the same engine when
    // that is later, to the release of its result buffer. An engine ends its
    // jobs in the order of their dispatches, which is checked here because the
    // count relies on it. Ends after the last counted completion are left out,
    // because the queue resets that close the run may drop jobs from their slots.
    function automatic void occupancy(int counted, longint horizon, ref longint occupied[8]);
      bit displaced[int];
      bit wanted[logic [31:0]];
      bit found[logic [31:0]];
      longint total;

      foreach (occupied[q]) occupied[q] = 0;
      foreach (sch_preemptions[i]) displaced[sch_preemptions[i].displaced] = 1;
      for (int i = 0; i < counted; i++) wanted[checked_tags[i]] = 1;
      check_eq("releases of engines that held no result", out_stray_releases, 0);

      total = 0;
      for (int engine = 0; engine < 4; engine++) begin
        int dispatches[$];
        int next;
        longint held_until;

        foreach (sch_dispatches[i])
        if (sch_dispatches[i].engine == engine && !displaced.exists(i)) dispatches.push_back(i);
        next = 0;
        held_until = 0;
        foreach (out_ends[i]) begin
          sch_dispatch_t dispatch;
          logic [31:0] tag;
          longint from;
          if (out_ends[i].engine != engine || out_ends[i].taken > horizon) continue;
          if (out_ends[i].ended < 0) break;
          tag = job_tag(out_ends[i].word);
          if (next >= dispatches.size()) begin
            fail($sformatf("engine %0d ended job %08h at cycle %0d without a dispatch", engine, tag,
                           out_ends[i].ended));
            return;
          end
          dispatch = sch_dispatches[dispatches[next]];
          next++;
          if (job_tag(dispatch.word) != tag) begin
            fail($sformatf("engine %0d ended job %08h at cycle %0d before job %08h, dispatched earlier",
                           engine, tag, out_ends[i].ended, job_tag(dispatch.word)));
            return;
          end
          from = dispatch.at > held_until ? dispatch.at : held_until;
          if (wanted.exists(tag)) begin
            occupied[job_queue(dispatch.word)] += out_ends[i].ended - from;
            total += out_ends[i].ended - from;
            found[tag] = 1;
          end
          held_until = out_ends[i].ended;
        end
      end

      check_eq("counted completions with a dispatch and an end at the engine ports", found.size(),
               counted);
      $display("occupancy of %0d completions: %0d engine cycles from dispatch to release", counted,
               total);
    endfunction

    // Export tests. Jobs are posted in file order, and each one gets a watcher
    // that notes when its record reaches the completion ring.

    longint record_at[logic [31:0]];
    logic [39:0] error_beat[int];
    longint reset_at[int];
    bit watch_stop;

    function automatic bit fits_in(logic [39:0] addr, int beats, logic [39:0] base, int bytes);
      return longint'(addr) >= longint'(base) &&
          longint'(addr) + 32 * longint'(beats) <= longint'(base) + longint'((bytes + 31) / 32 * 32);
    endfunction

    function automatic bit touches(logic [39:0] addr, int beats, logic [39:0] base, int bytes);
      return longint'(addr) < longint'(base) + longint'(bytes) &&
          longint'(addr) + 32 * longint'(beats) > longint'(base);
    endfunction

    function automatic bit in_areas(entry_t e, logic [39:0] addr, int beats);
      return fits_in(addr, beats, address(e.desc, TF_DW_OUT_LO), output_bytes(e.desc)) ||
          fits_in(addr, beats, address(e.desc, TF_DW_LLR_LO), field_k(e.desc));
    endfunction

    function automatic bit meets_areas(entry_t e, logic [39:0] addr, int beats);
      return touches(addr, beats, address(e.desc, TF_DW_OUT_LO), output_bytes(e.desc)) ||
          touches(addr, beats, address(e.desc, TF_DW_LLR_LO), field_k(e.desc));
    endfunction

    function automatic int open_transactions(int queue);
      int count = 0;
      for (int id = 0; id < 16; id++) begin
        for (int n = 0; n < unanswered_writes[id].size(); n++)
        if (logged_writes[unanswered_writes[id][n]].queue == queue) count++;
        for (int n = 0; n < open_reads[id].size(); n++) if (open_reads[id][n] == queue) count++;
      end
      return count;
    endfunction

    // Records go in at the tail, so only the slots from the host's head up to
    // the first one of the wrong phase can hold a new one. The cycle noted is
    // that of the W beat that wrote the record.
    task automatic watch_record(int queue, logic [31:0] tag);
      int slots;
      slots = u_host.h.cpl_entries(queue);
      while (!watch_stop) begin
        @(negedge clk);
        for (int n = 0; n < slots; n++) begin
          int position;
          record_t record;
          position = u_host.cpl_head[queue] + n;
          record = record_unpack(tf_tb_top.u_mem.peek_beat(
                                 u_host.cpl_base[queue] + 40'(32 * (position % slots))));
          if (record.phase != (u_host.cpl_phase[queue] ^ (position >= slots))) break;
          if (record.tag == tag) begin
            record_at[tag] = tf_tb_top.cycle - 1;
            return;
          end
        end
      end
    endtask

    task automatic post_export(int index);
      entry_t e;
      int allowed;
      e = entries[index];
      prepare(e);
      if ((e.flags & FLAG_BUS_EXPORT) != 0) begin
        logic [39:0] beat;
        beat = address(e.desc, TF_DW_LLR_LO) + 40'(32 * (e.flags >> FLAG_BEAT_SHIFT));
        tf_tb_top.u_mem.add_error(beat, beat + 40'd32, (e.flags & FLAG_DECERR) != 0 ?
                                  TF_AXI_RESP_DECERR : TF_AXI_RESP_SLVERR);
        error_beat[index] = beat;
      end
      allowed = status_bit(results[e.result].status);
      if ((e.flags & FLAG_ABORT_OK) != 0) allowed |= status_bit(TF_STATUS_ABORTED);
      u_host.h.post(e.queue, e.desc, allowed);
      u_host.h.doorbell(e.queue);
      fork
        automatic int queue = e.queue;
        automatic logic [31:0] tag = desc_word(e.desc, TF_DW_TAG);
        watch_record(queue, tag);
      join_none
    endtask

    // LLR beats of the job issued on AW before a cycle, from the log entry first on
    function automatic int llr_beats(entry_t e, longint limit, int first = 0);
      logic [39:0] llr = address(e.desc, TF_DW_LLR_LO);
      int k = field_k(e.desc);
      int beats = 0;
      for (int n = first; n < logged_writes.size(); n++)
      if (logged_writes[n].at < limit && logged_writes[n].id == int'(TF_DMA_CLIENT_OUT) &&
          logged_writes[n].queue == e.queue && touches(logged_writes[n].addr, logged_writes[n].beats, llr, k))
        beats += logged_writes[n].beats;
      return beats;
    endfunction

    // Queue reset once the job has issued the LLR beats its flags ask for
    task automatic reset_in_export(int index);
      entry_t e;
      int queue;
      logic [31:0] tag;
      int point;
      int total;
      int issued;
      int scanned;
      int aborted;
      int issued_before;
      string ending;
      longint start;
      longint written;
      longint reads;
      longint writes;

      e = entries[index];
      queue = e.queue;
      tag = desc_word(e.desc, TF_DW_TAG);
      point = e.flags >> FLAG_BEAT_SHIFT;
      total = (field_k(e.desc) + 31) / 32;
      start = tf_tb_top.cycle;
      issued = 0;
      scanned = 0;
      while (issued < point && tf_tb_top.cycle < start + 400000) begin
        @(posedge clk);
        issued += llr_beats(e, tf_tb_top.cycle + 1, scanned);
        scanned = logged_writes.size();
      end
      if (issued < point) begin
        fail($sformatf("queue %0d job (tag %0d) issued %0d of the %0d LLR beats awaited", queue,
                       tag, issued, point));
        return;
      end

      aborted = jobs_aborted;
      u_host.h.queue_reset(queue);
      written = tf_tb_top.u_corner.abort_at[queue];
      reset_at[index] = written;
      check_eq($sformatf("queue %0d transactions open at reset done", queue),
               open_transactions(queue), 0);
      issued_before = llr_beats(e, written);
      $display("[%0d] queue %0d reset written in cycle %0d, with %0d of the %0d LLR beats of its K = %0d job issued, %0d after it",
               tf_tb_top.cycle, queue, written, issued_before, total, field_k(e.desc),
               llr_beats(e, tf_tb_top.cycle + 1) - issued_before);
      check(issued_before < total, $sformatf(
            "queue %0d reset written after the whole export of its job was issued", queue));
      check(!record_at.exists(tag) || record_at[tag] > written, $sformatf(
            "queue %0d reset written after the record of its job", queue));

      reads = reads_started[queue];
      writes = writes_started[queue];
      u_host.h.wait_cycles(200);
      check_eq($sformatf("queue %0d bursts between reset done and enable", queue),
               reads_started[queue] - reads + writes_started[queue] - writes, 0);
      check_taken();
      ending = jobs_aborted > aborted ? "ABORTED" : "with its own status";
      $display("queue %0d job (tag %0d) ended %s", queue, tag, ending);
      u_host.h.enable_queue(queue);
    endtask

    // Output writes of the other queues before and after a cycle
    function automatic void others_around(int queue, longint at, string what);
      int ahead = 0;
      int later = 0;
      foreach (logged_writes[n])
      if (logged_writes[n].id == int'(TF_DMA_CLIENT_OUT) && logged_writes[n].queue != queue) begin
        if (logged_writes[n].at < at) ahead++;
        else later++;
      end
      $display("  %0d output bursts of other queues before %s, %0d after", ahead, what, later);
      check(ahead > 0 && later > 0, $sformatf("no other queue wrote output on both sides of %s", what));
    endfunction

    function automatic void check_export_log();
      int strays;
      strays = 0;
      foreach (logged_writes[n]) begin
        bit owned;
        if (logged_writes[n].id != int'(TF_DMA_CLIENT_OUT)) continue;
        owned = 0;
        foreach (entries[i])
        if (!entries[i].wait_only && entries[i].queue == logged_writes[n].queue &&
            in_areas(entries[i], logged_writes[n].addr, logged_writes[n].beats))
          owned = 1;
        if (!owned) begin
          if (strays < 4)
            $display("  output burst of queue %0d at 0x%010h, %0d beats, in cycle %0d",
                     logged_writes[n].queue, logged_writes[n].addr, logged_writes[n].beats,
                     logged_writes[n].at);
          strays++;
        end
      end
      check_eq("output bursts outside the output areas of their queue's jobs", strays, 0);

      // a record follows every response of its job's writes, and nothing follows it
      foreach (entries[i]) begin
        entry_t e;
        logic [31:0] tag;
        int open;
        int late;
        e = entries[i];
        if (e.wait_only) continue;
        tag = desc_word(e.desc, TF_DW_TAG);
        if (!record_at.exists(tag)) begin
          fail($sformatf("queue %0d job %0d: no record seen in its ring", e.queue, i));
          continue;
        end
        open = 0;
        late = 0;
        foreach (logged_writes[n])
        if (logged_writes[n].id == int'(TF_DMA_CLIENT_OUT) && logged_writes[n].queue == e.queue &&
            meets_areas(e, logged_writes[n].addr, logged_writes[n].beats)) begin
          if (logged_writes[n].answered < 0 || logged_writes[n].answered >= record_at[tag]) open++;
          if (logged_writes[n].at > record_at[tag]) late++;
        end
        check_eq($sformatf("queue %0d job %0d output bursts unanswered when its record was written",
                           e.queue, i), open, 0);
        check_eq($sformatf("queue %0d job %0d output bursts after its record", e.queue, i), late,
                 0);
      end

      foreach (error_beat[i]) begin
        entry_t e;
        int hit;
        int later;
        longint last;
        logic [1:0] resp;
        e = entries[i];
        resp = (e.flags & FLAG_DECERR) != 0 ? TF_AXI_RESP_DECERR : TF_AXI_RESP_SLVERR;
        hit = -1;
        foreach (logged_writes[n])
        if (hit < 0 && logged_writes[n].queue == e.queue &&
            touches(logged_writes[n].addr, logged_writes[n].beats, error_beat[i], 32))
          hit = n;
        if (hit < 0) begin
          fail($sformatf("queue %0d job %0d never wrote its LLR beat at 0x%010h", e.queue, i,
                         error_beat[i]));
          continue;
        end
        check_eq($sformatf("queue %0d job %0d response of the burst at 0x%010h", e.queue, i,
                           logged_writes[hit].addr), logged_writes[hit].resp, resp);
        later = 0;
        last = -1;
        foreach (logged_writes[n])
        if (logged_writes[n].queue == e.queue &&
            meets_areas(e, logged_writes[n].addr, logged_writes[n].beats)) begin
          if (logged_writes[n].at > logged_writes[hit].answered) later++;
          last = logged_writes[n].at;
        end
        $display("queue %0d job %0d (K = %0d): %s on LLR beat %0d answered in cycle %0d, %0d output bursts of the job after it, its last in cycle %0d, record in cycle %0d",
                 e.queue, i, field_k(e.desc), resp == TF_AXI_RESP_DECERR ? "DECERR" : "SLVERR",
                 e.flags >> FLAG_BEAT_SHIFT, logged_writes[hit].answered, later, last,
                 record_at.exists(desc_word(e.desc, TF_DW_TAG)) ? record_at[desc_word(e.desc, TF_DW_TAG)] : -1);
        others_around(e.queue, logged_writes[hit].answered, "the error response");
      end
      foreach (reset_at[i]) others_around(entries[i].queue, reset_at[i], "the reset write");
    endfunction

    task automatic test_export();
      int queues[$];
      log_bursts = 1;
      for (int q = 0; q < 8; q++)
      if (cfg[q].valid) begin
        setup(q);
        queues.push_back(q);
      end

      foreach (entries[i]) begin
        if (entries[i].wait_only) begin
          logic [31:0] status;
          int queue = entries[i].queue;
          finish_queue(queue);
          u_host.h.queue_status(queue, status);
          check_eq($sformatf("queue %0d QSTATUS error", queue), status[TF_QSTAT_ERROR_BIT], 0);
          u_host.h.reg_read(tenant_reg(queue, TF_TQ_IRQ_STATUS), status);
          check_eq($sformatf("queue %0d IRQ_STATUS error", queue), status[TF_IRQ_ERROR_BIT], 0);
          continue;
        end
        post_export(i);
        if ((entries[i].flags & FLAG_RESET_EXPORT) != 0) reset_in_export(i);
      end
      foreach (queues[n]) finish_queue(queues[n]);

      watch_stop = 1;
      wait fork;
      check_export_log();
      check_eq("jobs completed", jobs_checked, job_of_tag.size());
      $display("export: %0d write bursts, %0d jobs, %0d ended ABORTED", logged_writes.size(),
               jobs_checked, jobs_aborted);
    endtask

    task automatic run(string name);
      string file;
      int latency;

      u_host.dispatch_possible = 1;
      if (!$value$plusargs("jobs=%s", file)) begin
        fail("decode tests need +jobs=FILE from gen_jobs.py");
        return;
      end

      if (!load(file)) return;
      case (name)
        "top_throughput", "top_throughput_pair_change", "top_throughput_harq",
            "top_throughput_export", "top_latency":
        memory(100, 100, 0);
        "top_fairness", "top_failing_tenant", "top_heavy_load": memory(1, 40, 0);
        "decode_export_random", "top_export_errors", "top_export_queue_reset": begin
          memory(1, 120, 20);
          tf_tb_top.u_mem.aw_stall_percent = 50;
          tf_tb_top.u_mem.w_stall_percent = 50;
          tf_tb_top.u_mem.b_stall_percent = 50;
        end
        default: memory(1, 60, 20);
      endcase
      if ($value$plusargs("write_latency=%d", latency)) begin
        tf_tb_top.u_mem.write_latency = latency;
        $display("write responses after %0d cycles", latency);
      end
      case (name)
        "decode_global_reset": test_global_reset();
        "top_throughput", "top_throughput_pair_change", "top_throughput_harq",
            "top_throughput_export":
        test_throughput(name);
        "top_fairness": test_fairness();
        "top_failing_tenant": test_failing_tenant();
        "top_drr_zero": test_drr_zero();
        "top_heavy_load": test_heavy_load();
        "top_export_errors", "top_export_queue_reset": test_export();
        default: run_all();
      endcase

      check(jobs_checked != 0, "no decode job was checked");
      $display("decode: %0d jobs checked, %0d ended ABORTED", jobs_checked, jobs_aborted);
    endtask

  endclass

  decode_c d = new;

endmodule
