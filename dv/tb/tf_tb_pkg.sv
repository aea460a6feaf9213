// Scoreboard counters, descriptor builder and descriptor rules for the top testbench
package tf_tb_pkg;

  `include "tf_defs.vh"

  // Scoreboard
  int checks;
  int errors;
  int error_limit = 50;

  function automatic void fail(string message);
    errors++;
    if (errors <= error_limit) $display("[%0t] ERROR: %s", $time, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic void check_eq(string what, longint got, longint expected);
    checks++;
    if (got != expected) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, expected));
  endfunction

  // Random numbers from the seeded $urandom stream
  function automatic int unsigned random_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit random_percent(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  // Size of each queue's window and HARQ partition in the standard layout
  localparam logic [39:0] LAYOUT_SPAN = 40'h0100_0000;

  // Register addresses
  function automatic logic [15:0] priv_queue_reg(int queue, logic [7:0] offset);
    return 16'(TF_PQ_BASE) + 16'(TF_PQ_STRIDE) * 16'(queue) + 16'(offset);
  endfunction

  function automatic logic [15:0] tenant_reg(int queue, logic [11:0] offset);
    return 16'(TF_PAGE_BYTES * (queue + 1)) + 16'(offset);
  endfunction

  // Completion status masks
  function automatic int status_bit(int status);
    return 1 << status;
  endfunction

  function automatic string status_name(int status);
    case (status)
      TF_STATUS_OK: return "OK";
      TF_STATUS_CRC_FAIL: return "CRC_FAIL";
      TF_STATUS_BAD_DESCRIPTOR: return "BAD_DESCRIPTOR";
      TF_STATUS_TABLE: return "TABLE";
      TF_STATUS_WINDOW: return "WINDOW";
      TF_STATUS_HARQ: return "HARQ";
      TF_STATUS_BUS: return "BUS";
      TF_STATUS_ABORTED: return "ABORTED";
      default: return $sformatf("status %0d", status);
    endcase
  endfunction

  // Descriptor fields, one integer per field of the descriptor table
  typedef logic [TF_DESC_WIDTH-1:0] desc_t;

  typedef struct {
    int op;
    int code;
    int interleaver;
    int reuse;
    int format;
    int modulation;
    int harq;
    int export_llr;
    int early;
    int iterations;
    int k;
    int filler;
    int e;
    int k0;
    int f1;
    int f2;
    logic [31:0] tag;
    logic [39:0] input_addr;
    logic [39:0] output_addr;
    logic [39:0] llr_addr;
    logic [39:0] table_addr;
    logic [23:0] harq_in;
    logic [23:0] harq_out;
  } desc_fields_t;

  function automatic logic [31:0] desc_word(desc_t desc, int index);
    return desc[32*index+:32];
  endfunction

  function automatic void set_desc_word(ref desc_t desc, input int index, input logic [31:0] value);
    desc[32*index+:32] = value;
  endfunction

  function automatic desc_t desc_pack(desc_fields_t f);
    desc_t desc;
    logic [31:0] word;
    desc = '0;

    word = '0;
    word[1:0] = 2'(f.op);
    word[2] = 1'(f.code);
    word[3] = 1'(f.interleaver);
    word[4] = 1'(f.reuse);
    word[6:5] = 2'(f.format);
    word[10:8] = 3'(f.modulation);
    word[12:11] = 2'(f.harq);
    word[13] = 1'(f.export_llr);
    word[15:14] = 2'(f.early);
    word[19:16] = 4'(f.iterations);
    set_desc_word(desc, 0, word);

    set_desc_word(desc, TF_DW_K, {2'b0, 14'(f.filler), 2'b0, 14'(f.k)});
    set_desc_word(desc, TF_DW_E, {12'b0, 20'(f.e)});
    set_desc_word(desc, TF_DW_K0, {17'b0, 15'(f.k0)});
    set_desc_word(desc, TF_DW_QPP, {2'b0, 14'(f.f2), 2'b0, 14'(f.f1)});
    set_desc_word(desc, TF_DW_TAG, f.tag);
    set_desc_word(desc, TF_DW_IN_LO, f.input_addr[31:0]);
    set_desc_word(desc, TF_DW_IN_HI, {24'b0, f.input_addr[39:32]});
    set_desc_word(desc, TF_DW_OUT_LO, f.output_addr[31:0]);
    set_desc_word(desc, TF_DW_OUT_HI, {24'b0, f.output_addr[39:32]});
    set_desc_word(desc, TF_DW_LLR_LO, f.llr_addr[31:0]);
    set_desc_word(desc, TF_DW_LLR_HI, {24'b0, f.llr_addr[39:32]});
    set_desc_word(desc, TF_DW_TABLE_LO, f.table_addr[31:0]);
    set_desc_word(desc, TF_DW_TABLE_HI, {24'b0, f.table_addr[39:32]});
    set_desc_word(desc, TF_DW_HARQ_IN, {8'b0, f.harq_in});
    set_desc_word(desc, TF_DW_HARQ_OUT, {8'b0, f.harq_out});
    return desc;
  endfunction

  // Rate matching sizes
  function automatic int circular_size(int k);
    return 3 * 32 * ((k + 4 + 31) / 32);
  endfunction

  function automatic int natural_input_bytes(int k);
    return 3 * (k + 4);
  endfunction

  // Engine cycle model. A half-iteration runs W n0 + 2 ceil(L0 / 2) + P cycles in
  // the MAP units, with n0 windows in segment 0 (or in the short sub-block) and L0
  // the length of its last one, and the barrier and the next start add 10. A slot
  // lasts W cycles, rounded up to even for a window of odd length M below 64.
  localparam int MAP_PIPELINE = 23;
  localparam int BARRIER_CYCLES = 10;

  // Reset value of HALF_ITER_COST, the C of every decode charge
  localparam int HALF_ITER_COST_RESET = 65;

  function automatic int map_cycles(int k);
    int m = k / 8;
    int window;
    int windows;
    int last;
    if (m > 128) begin
      window = 32;
      windows = ((m + 1) / 2 + window - 1) / window;
      last = (m + 1) / 2 - window * (windows - 1);
    end else begin
      window = m < 64 ? m : 64;
      windows = (m + window - 1) / window;
      last = m - window * (windows - 1);
    end
    return 2 * ((window + 1) / 2) * windows + 2 * ((last + 1) / 2) + MAP_PIPELINE;
  endfunction

  // An interleaved QPP half-iteration with K / 8 odd is paced, every unstalled cycle
  // followed by a stalled one, so its MAP units take twice their cycles
  function automatic bit paced_job(desc_t desc);
    logic [31:0] word0 = desc_word(desc, 0);
    int k = int'(desc_word(desc, TF_DW_K) & 32'h3FFF);
    return word0[TF_D0_ILV_BIT] == TF_ILV_QPP && (k / 8) % 2 == 1;
  endfunction

  function automatic int half_iteration_cycles(int k, bit paced);
    return (paced ? 2 : 1) * map_cycles(k) + BARRIER_CYCLES;
  endfunction

  // Odd half-iterations run decoder 1 in natural order, even ones decoder 2 interleaved
  function automatic longint decode_cycles(int k, int halves, bit paced);
    return longint'((halves + 1) / 2) * half_iteration_cycles(k, 0) +
        longint'(halves / 2) * half_iteration_cycles(k, paced);
  endfunction

  // DRR charge of a decode job at a cap of halves / 2 iterations
  function automatic longint decode_charge(int k, int halves, bit paced, int half_cost);
    longint per_half = longint'((k > 1024 ? k / 16 : k / 8) + half_cost);
    return longint'(halves + (paced ? halves / 2 : 0)) * per_half;
  endfunction

  // Bits of each word that carry no field
  function automatic logic [31:0] unused_bits(int index);
    case (index)
      0: return 32'hFFF0_0080;
      TF_DW_K: return 32'hC000_C000;
      TF_DW_E: return 32'hFFF0_0000;
      TF_DW_K0: return 32'hFFFF_8000;
      TF_DW_QPP: return 32'hC000_C000;
      TF_DW_TAG: return 32'h0000_0000;
      TF_DW_IN_LO, TF_DW_OUT_LO, TF_DW_LLR_LO, TF_DW_TABLE_LO: return 32'h0000_001F;
      TF_DW_IN_HI, TF_DW_OUT_HI, TF_DW_LLR_HI, TF_DW_TABLE_HI: return 32'hFFFF_FF00;
      default: return 32'hFF00_001F;
    endcase
  endfunction

  // descriptor rules of tf_qm, written apart from the RTL
  function automatic bit desc_is_bad(desc_t desc);
    logic [31:0] word0;
    int op, format, harq, modulation, k, filler, e, k0, f1, f2, bits_per_symbol;
    bit interleaver;

    word0 = desc_word(desc, 0);
    op = int'(word0[1:0]);
    interleaver = word0[3];
    format = int'(word0[6:5]);
    modulation = int'(word0[10:8]);
    harq = int'(word0[12:11]);
    k = int'(desc_word(desc, TF_DW_K) & 32'h3FFF);
    filler = int'((desc_word(desc, TF_DW_K) >> 16) & 32'h3FFF);
    e = int'(desc_word(desc, TF_DW_E) & 32'hF_FFFF);
    k0 = int'(desc_word(desc, TF_DW_K0) & 32'h7FFF);
    f1 = int'(desc_word(desc, TF_DW_QPP) & 32'h3FFF);
    f2 = int'((desc_word(desc, TF_DW_QPP) >> 16) & 32'h3FFF);
    bits_per_symbol = 2 * (modulation + 1);

    if (op > 2 || format > 2 || harq > 2) return 1;
    for (int index = 0; index < TF_DESC_WORDS; index++)
    if ((desc_word(desc, index) & unused_bits(index)) != 0) return 1;
    if (k % 8 != 0 || k < TF_K_MIN || k > TF_K_MAX || filler >= k) return 1;
    if ((format == TF_FORMAT_CIRCULAR || op == TF_OP_ENCODE) && (e < 1 || k0 >= circular_size(k)))
      return 1;
    if (interleaver == TF_ILV_QPP && (f1 % 2 == 0 || f2 % 2 != 0 || f1 >= k || f2 >= k)) return 1;
    if (format == TF_FORMAT_SYMBOLS && modulation > 4) return 1;
    if (format == TF_FORMAT_SYMBOLS && e % bits_per_symbol != 0) return 1;
    if (format == TF_FORMAT_SYMBOLS && op == TF_OP_DEMAP && harq != TF_HARQ_NONE) return 1;
    if (harq == TF_HARQ_COMBINE && desc_word(
            desc, TF_DW_HARQ_IN
        ) == desc_word(
            desc, TF_DW_HARQ_OUT
        ))
      return 1;
    if (op == TF_OP_ENCODE && format == TF_FORMAT_SYMBOLS) return 1;
    if (op == TF_OP_DEMAP && format != TF_FORMAT_SYMBOLS) return 1;
    return 0;
  endfunction

  // A decode job that passes every rule, with its buffers placed from base
  function automatic desc_fields_t desc_decode(logic [31:0] tag, logic [39:0] base);
    desc_fields_t f;
    f.op = TF_OP_DECODE;
    f.code = TF_CODE_LTE;
    f.interleaver = TF_ILV_QPP;
    f.reuse = 0;
    f.format = TF_FORMAT_CIRCULAR;
    f.modulation = 0;
    f.harq = TF_HARQ_NONE;
    f.export_llr = 0;
    f.early = TF_ET_OFF;
    f.iterations = 0;
    f.k = 40;
    f.filler = 0;
    f.e = 132;
    f.k0 = 0;
    f.f1 = 3;
    f.f2 = 10;
    f.tag = tag;
    f.input_addr = base;
    f.output_addr = base + 40'h1000;
    f.llr_addr = base + 40'h2000;
    f.table_addr = base + 40'h3000;
    f.harq_in = 24'h0;
    f.harq_out = 24'h0;
    return f;
  endfunction

  // Ways to break a descriptor, each against one rule
  localparam int BAD_KINDS = 31;

  function automatic string bad_kind_name(int kind);
    case (kind)
      0: return "operation 3";
      1: return "format 3";
      2: return "HARQ mode 3";
      3: return "word 0 unused bit";
      4: return "word 1 unused bit";
      5: return "word 2 unused bit";
      6: return "word 3 unused bit";
      7: return "word 4 unused bit";
      8: return "unaligned address";
      9: return "address high unused bit";
      10: return "HARQ offset unused bit";
      11: return "K not a multiple of 8";
      12: return "K below 40";
      13: return "K above 8960";
      14: return "filler not below K";
      15: return "E zero with circular input";
      16: return "k0 not below Ncb";
      17: return "f1 even";
      18: return "f2 odd";
      19: return "f1 not below K";
      20: return "f2 not below K";
      21: return "E not a multiple of the symbol bits";
      22: return "demap with HARQ";
      23: return "combine with equal offsets";
      24: return "encode with symbol format";
      25: return "K zero";
      26: return "table address unaligned";
      27: return "encode in natural order with E zero";
      28: return "encode in natural order with k0 not below Ncb";
      29: return "symbol input with modulation above 4";
      30: return "demap with natural order";
      default: return "unknown";
    endcase
  endfunction

  function automatic desc_t desc_bad(int kind, logic [31:0] tag, logic [39:0] base);
    desc_fields_t f;
    desc_t desc;
    int index;
    logic [31:0] bits;
    f = desc_decode(tag, base);

    case (kind)
      0: f.op = 3;
      1: f.format = 3;
      2: f.harq = 3;
      11: f.k = 8 * random_range(5, 1120) + random_range(1, 7);
      12: f.k = 8 * random_range(1, 4);
      13: f.k = 8 * random_range(1121, 2047);
      14: begin
        f.k = 8 * random_range(5, 100);
        f.filler = f.k + 8 * random_range(0, 3);
      end
      15: f.e = 0;
      16: begin
        f.k  = 8 * random_range(5, 1120);
        f.f1 = 1;
        f.f2 = 0;
        f.k0 = circular_size(f.k) + random_range(0, 2);
      end
      17: f.f1 = 2 * random_range(1, 19);
      18: f.f2 = 2 * random_range(0, 19) + 1;
      19: f.f1 = 41 + 2 * random_range(0, 20);
      20: f.f2 = 40 + 2 * random_range(0, 20);
      21: begin
        f.format = TF_FORMAT_SYMBOLS;
        f.modulation = 1;
        f.e = 4 * random_range(1, 100) + 2;
      end
      22: begin
        f.op = TF_OP_DEMAP;
        f.format = TF_FORMAT_SYMBOLS;
        f.e = 64;
        f.harq = random_range(1, 2);
        f.harq_in = 24'h1000;
        f.harq_out = 24'h2000;
      end
      23: begin
        f.harq = TF_HARQ_COMBINE;
        f.harq_in = 24'h2000;
        f.harq_out = 24'h2000;
      end
      24: begin
        f.op = TF_OP_ENCODE;
        f.format = TF_FORMAT_SYMBOLS;
        f.e = 64;
      end
      25: f.k = 0;
      27: begin
        f.op = TF_OP_ENCODE;
        f.format = TF_FORMAT_NATURAL;
        f.harq = TF_HARQ_NONE;
        f.e = 0;
      end
      28: begin
        f.op = TF_OP_ENCODE;
        f.format = TF_FORMAT_NATURAL;
        f.harq = TF_HARQ_NONE;
        f.k = 8 * random_range(5, 1120);
        f.f1 = 1;
        f.f2 = 0;
        f.k0 = circular_size(f.k) + random_range(0, 2);
      end
      29: begin
        f.format = TF_FORMAT_SYMBOLS;
        f.modulation = random_range(5, 7);
        f.harq = TF_HARQ_NONE;
        f.e = 240 * random_range(1, 10);
      end
      30: begin
        f.op = TF_OP_DEMAP;
        f.format = TF_FORMAT_NATURAL;
        f.harq = TF_HARQ_NONE;
      end
      default: ;
    endcase
    desc = desc_pack(f);

    // raw bits outside every field
    case (kind)
      3, 4, 5, 6, 7: begin
        index = (kind == 3) ? 0 : (kind == 4) ? TF_DW_K : (kind == 5) ? TF_DW_E :
            (kind == 6) ? TF_DW_K0 : TF_DW_QPP;
        set_desc_word(desc, index, desc_word(desc, index) | random_unused_bit(index));
      end
      8: begin
        index = TF_DW_IN_LO + 2 * random_range(0, 2);
        set_desc_word(desc, index, desc_word(desc, index) | random_unused_bit(index));
      end
      9: begin
        index = TF_DW_IN_HI + 2 * random_range(0, 3);
        set_desc_word(desc, index, desc_word(desc, index) | random_unused_bit(index));
      end
      10: begin
        index = TF_DW_HARQ_IN + random_range(0, 1);
        set_desc_word(desc, index, desc_word(desc, index) | random_unused_bit(index));
      end
      26: set_desc_word(desc, TF_DW_TABLE_LO, desc_word(desc, TF_DW_TABLE_LO) | 32'h10);
      default: ;
    endcase
    return desc;
  endfunction

  function automatic logic [31:0] random_unused_bit(int index);
    logic [31:0] mask;
    int position;
    mask = unused_bits(index);
    do position = random_range(0, 31); while (!mask[position]);
    return 32'd1 << position;
  endfunction

  // Completion record fields
  typedef struct {
    int status;
    int queue;
    int half_iterations;
    bit phase;
    logic [31:0] tag;
    int index;
    logic [31:0] cycles;
    logic [127:0] rest;
    logic [31:0] word0;
    logic [31:0] word2;
  } record_t;

  function automatic record_t record_unpack(logic [255:0] beat);
    record_t r;
    r.word0 = beat[31:0];
    r.word2 = beat[95:64];
    r.status = int'(beat[3:0]);
    r.queue = int'(beat[10:8]);
    r.half_iterations = int'(beat[20:16]);
    r.phase = beat[31];
    r.tag = beat[63:32];
    r.index = int'(beat[75:64]);
    r.cycles = beat[127:96];
    r.rest = beat[255:128];
    return r;
  endfunction

  // Scheduler events at the ports of tf_sch, logged by tf_tb_sch_mon
  typedef logic [TF_JOB_WIDTH-1:0] job_word_t;

  // started and freed are the cycles in which the slot's started flag rose
  // and its busy flag fell, and filled the cycle in which tf_rr was ready for
  // the next load command again, or -1
  typedef struct {
    longint at;
    int engine;
    int slot;
    job_word_t word;
    longint started;
    longint freed;
    longint filled;
  } sch_dispatch_t;

  // A cancel taken by an engine. displaced indexes the job emptied from its
  // slot in sch_dispatches, and running the job that started last on the
  // engine. running_on is set if that job still held its slot, started, at
  // the cancel.
  typedef struct {
    longint at;
    int engine;
    int slot;
    int displaced;
    bit displaced_started;
    int running;
    bit running_on;
  } sch_preemption_t;

  typedef struct {
    longint at;
    job_word_t word;
  } sch_return_t;

  sch_dispatch_t sch_dispatches[$];
  sch_preemption_t sch_preemptions[$];
  sch_return_t sch_returns[$];

  // Results taken by tf_out from the engines, logged by tf_tb_out_mon. ended
  // is the cycle of res_release for a result with data and the take for any
  // other, and -1 while the result buffer is still held.
  typedef struct {
    longint taken;
    longint ended;
    int engine;
    int status;
    job_word_t word;
  } out_end_t;

  out_end_t out_ends[$];
  int out_stray_releases;

  function automatic logic [31:0] job_tag(job_word_t word);
    return word[TF_JOB_DESC_LSB+32*TF_DW_TAG+:32];
  endfunction

  function automatic int job_queue(job_word_t word);
    return int'(word[TF_JOB_HANDLE_LSB+TF_HANDLE_QUEUE_LSB+:TF_QUEUE_WIDTH]);
  endfunction

  function automatic bit job_latency(job_word_t word);
    return word[TF_JOB_SET_LSB+TF_SET_LATENCY_BIT];
  endfunction

  // Register map of the interface specification, with reset values and
  // implemented bits, shared by the top-level and tf_qm testbenches
  typedef enum {
    RO,
    RW,
    WC,
    W1C,
    W1S
  } access_t;

  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] bits;
    access_t access;
    string name;
  } reg_t;

  function automatic reg_t make_reg(logic [15:0] addr, logic [31:0] reset, logic [31:0] bits,
                                    access_t access, string name);
    reg_t r;
    r.addr   = addr;
    r.reset  = reset;
    r.bits   = bits;
    r.access = access;
    r.name   = name;
    return r;
  endfunction

  function automatic void register_map(ref reg_t regs[$]);
    regs.delete();
    regs.push_back(make_reg(TF_REG_ID, 32'h5446_0001, 32'hFFFF_FFFF, RO, "ID"));
    regs.push_back(make_reg(TF_REG_CONFIG, 32'h0460_0884, 32'h0FFF_0FFF, RO, "CONFIG"));
    regs.push_back(make_reg(TF_REG_CTRL, 0, 32'h1, W1S, "CTRL"));
    regs.push_back(make_reg(TF_REG_STATUS, 0, 32'h1, RO, "STATUS"));
    regs.push_back(make_reg(TF_REG_DRR_QUANTUM, 64, 32'hFFFF, RW, "DRR_QUANTUM"));
    regs.push_back(make_reg(TF_REG_HALF_ITER_COST, HALF_ITER_COST_RESET, 32'hFF, RW,
                            "HALF_ITER_COST"));
    regs.push_back(make_reg(TF_REG_CORRECTION_CLAMP, 4096, 32'hFFFF, RW, "CORRECTION_CLAMP"));
    for (int q = 0; q < 8; q++) begin
      string p = $sformatf("queue %0d ", q);
      regs.push_back(
          make_reg(priv_queue_reg(q, TF_PQ_WIN_BASE_LO), 0, 32'hFFFF_FFE0, WC, {p, "WIN_BASE_LO"}
          ));
      regs.push_back(make_reg(
                     priv_queue_reg(q, TF_PQ_WIN_BASE_HI), 0, 32'hFF, WC, {p, "WIN_BASE_HI"}));
      regs.push_back(
          make_reg(
          priv_queue_reg(q, TF_PQ_WIN_LIMIT_LO), 0, 32'hFFFF_FFE0, WC, {p, "WIN_LIMIT_LO"}));
      regs.push_back(make_reg(
                     priv_queue_reg(q, TF_PQ_WIN_LIMIT_HI), 0, 32'hFF, WC, {p, "WIN_LIMIT_HI"}));
      regs.push_back(
          make_reg(
          priv_queue_reg(q, TF_PQ_HARQ_BASE_LO), 0, 32'hFFFF_FFE0, WC, {p, "HARQ_BASE_LO"}));
      regs.push_back(make_reg(
                     priv_queue_reg(q, TF_PQ_HARQ_BASE_HI), 0, 32'hFF, WC, {p, "HARQ_BASE_HI"}));
      regs.push_back(
          make_reg(
          priv_queue_reg(q, TF_PQ_HARQ_LIMIT_LO), 0, 32'hFFFF_FFE0, WC, {p, "HARQ_LIMIT_LO"}));
      regs.push_back(
          make_reg(priv_queue_reg(q, TF_PQ_HARQ_LIMIT_HI), 0, 32'hFF, WC, {p, "HARQ_LIMIT_HI"}));
      regs.push_back(make_reg(
                     priv_queue_reg(q, TF_PQ_SCHED), 32'h801, 32'h0001_0FFF, RW, {p, "SCHED"}));
      regs.push_back(make_reg(
                     priv_queue_reg(q, TF_PQ_DECODE), 32'h1026, 32'h1F3F, RW, {p, "DECODE"}));
      regs.push_back(make_reg(
                     priv_queue_reg(q, TF_PQ_CRC_POLY), 0, 32'hFF_FFFF, RW, {p, "CRC_POLY"}));
      regs.push_back(make_reg(
                     priv_queue_reg(q, TF_PQ_CRC_LENGTH), 0, 32'h1F, RW, {p, "CRC_LENGTH"}));
      regs.push_back(make_reg(
                     priv_queue_reg(q, TF_PQ_CRC_INIT), 0, 32'hFF_FFFF, RW, {p, "CRC_INIT"}));
      for (int n = 0; n < 8; n++) begin
        logic [31:0] identity;
        for (int i = 0; i < 4; i++) identity[8*i+:8] = 8'(4 * n + i);
        regs.push_back(make_reg(
                       priv_queue_reg(
                           q, TF_PQ_COLPERM + 8'(4 * n)
                       ),
                       identity,
                       32'h1F1F_1F1F,
                       RW,
                       $sformatf(
                           "%sCOLPERM%0d", p, n)
                       ));
      end

      regs.push_back(
          make_reg(tenant_reg(q, TF_TQ_DESC_BASE_LO), 0, 32'hFFFF_FFC0, WC, {p, "DESC_BASE_LO"}));
      regs.push_back(make_reg(
                     tenant_reg(q, TF_TQ_DESC_BASE_HI), 0, 32'hFF, WC, {p, "DESC_BASE_HI"}));
      regs.push_back(make_reg(tenant_reg(q, TF_TQ_DESC_SIZE), 0, 32'hF, WC, {p, "DESC_SIZE"}));
      regs.push_back(make_reg(tenant_reg(q, TF_TQ_DESC_TAIL), 0, 32'hFFF, RW, {p, "DESC_TAIL"}));
      regs.push_back(make_reg(tenant_reg(q, TF_TQ_DESC_HEAD), 0, 32'hFFF, RO, {p, "DESC_HEAD"}));
      regs.push_back(make_reg(
                     tenant_reg(q, TF_TQ_CPL_BASE_LO), 0, 32'hFFFF_FFE0, WC, {p, "CPL_BASE_LO"}));
      regs.push_back(make_reg(tenant_reg(q, TF_TQ_CPL_BASE_HI), 0, 32'hFF, WC, {p, "CPL_BASE_HI"}
                     ));
      regs.push_back(make_reg(tenant_reg(q, TF_TQ_CPL_SIZE), 0, 32'hF, WC, {p, "CPL_SIZE"}));
      regs.push_back(make_reg(tenant_reg(q, TF_TQ_CPL_TAIL), 0, 32'hFFF, RO, {p, "CPL_TAIL"}));
      regs.push_back(make_reg(tenant_reg(q, TF_TQ_CPL_HEAD), 0, 32'hFFF, RW, {p, "CPL_HEAD"}));
      regs.push_back(make_reg(tenant_reg(q, TF_TQ_IRQ_ENABLE), 0, 32'h7, RW, {p, "IRQ_ENABLE"}));
      regs.push_back(make_reg(tenant_reg(q, TF_TQ_IRQ_STATUS), 0, 32'h7, W1C, {p, "IRQ_STATUS"}));
      regs.push_back(make_reg(tenant_reg(q, TF_TQ_CTRL), 0, 32'h7, W1S, {p, "QCTRL"}));
      regs.push_back(make_reg(
                     tenant_reg(q, TF_TQ_STATUS), 32'h10, 32'h000F_033F, RO, {p, "QSTATUS"}));
      for (int n = 0; n < 8; n++)
      regs.push_back(make_reg(
                     tenant_reg(
                         q, TF_TQ_STAT_JOBS_LO + 12'(4 * n)
                     ),
                     0,
                     32'hFFFF_FFFF,
                     RO,
                     $sformatf(
                         "%sSTAT word %0d", p, n)
                     ));
    end
  endfunction

endpackage
