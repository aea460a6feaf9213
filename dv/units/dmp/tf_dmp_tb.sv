// tf_dmp against the model's LLRs
module tf_dmp_tb;

  `include "tf_defs.vh"

  localparam int SYMBOL_BITS = 256;
  localparam int LLR_BITS = 320;

  typedef struct {
    logic [2:0] count;
    logic [2:0] modulation;
    logic [1:0] correction;
    logic owner;
    logic last;
    logic [SYMBOL_BITS-1:0] symbols;
    logic [5:0] llr_count;
    logic [LLR_BITS-1:0] llr;
  } group_t;

  group_t groups[$];
  string vectors;
  int seed;
  int gap_percent;
  int stall_percent;
  bit rate_mode;
  longint max_cycles;

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  bit clk = 0;
  bit rst_n = 1;
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR: %s", cycle, message);
  endfunction

  // DUT
  logic                   in_valid;
  logic [SYMBOL_BITS-1:0] in_symbols;
  logic [            2:0] in_count;
  logic [            2:0] in_modulation;
  logic [            1:0] in_correction;
  logic                   in_owner;
  logic                   in_last;
  logic                   out_ready;
  wire                    in_ready;
  wire                    out_valid;
  wire  [   LLR_BITS-1:0] out_llr;
  wire  [            5:0] out_count;
  wire                    out_owner;
  wire                    out_last;

  tf_dmp dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_symbols   (in_symbols),
      .in_count     (in_count),
      .in_modulation(in_modulation),
      .in_correction(in_correction),
      .in_owner     (in_owner),
      .in_last      (in_last),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_llr      (out_llr),
      .out_count    (out_count),
      .out_owner    (out_owner),
      .out_last     (out_last)
  );

  // Vectors
  function automatic bit load(string path);
    int fd;
    int fields;
    string line;
    group_t g;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open vectors '%s'", path));
      return 0;
    end
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2) continue;
      fields = $sscanf(
          line,
          "%h %h %h %h %h %h %h %h",
          g.count,
          g.modulation,
          g.correction,
          g.owner,
          g.last,
          g.symbols,
          g.llr_count,
          g.llr
      );
      if (fields != 8) begin
        fail($sformatf("bad vector line '%s'", line));
        return 0;
      end
      groups.push_back(g);
    end
    $fclose(fd);
    return groups.size() != 0;
  endfunction

  // input driver, groups in file order with random gaps and junk while idle
  int next_in = 0;
  int gap = 0;
  longint first_in = -1;
  longint last_in = -1;
  longint in_bubbles = 0;

  task automatic junk_inputs();
    for (int n = 0; n < SYMBOL_BITS / 32; n++) in_symbols[32*n+:32] <= $urandom;
    in_count      <= 3'($urandom);
    in_modulation <= 3'($urandom);
    in_correction <= 2'($urandom);
    in_owner      <= 1'($urandom);
    in_last       <= 1'($urandom);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 0;
      junk_inputs();
    end else begin
      int taken;
      taken = next_in;
      if (in_valid && in_ready) begin
        if (first_in < 0) first_in = cycle;
        last_in = cycle;
        taken++;
      end else if (in_valid && first_in >= 0) begin
        in_bubbles++;
      end
      if (!in_valid || in_ready) begin
        if (taken < groups.size() && gap == 0) begin
          in_valid      <= 1;
          in_symbols    <= groups[taken].symbols;
          in_count      <= groups[taken].count;
          in_modulation <= groups[taken].modulation;
          in_correction <= groups[taken].correction;
          in_owner      <= groups[taken].owner;
          in_last       <= groups[taken].last;
          gap = random_percent(gap_percent) ? int'($urandom_range(1, 6)) : 0;
        end else begin
          in_valid <= 0;
          junk_inputs();
          if (gap != 0) gap--;
        end
      end
      next_in = taken;
    end
  end

  function automatic bit random_percent(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  // Output monitor against the model
  int next_out = 0;
  longint first_out = -1;
  longint last_out = -1;
  longint out_bubbles = 0;
  bit stalled = 0;
  logic [LLR_BITS-1:0] held_llr;
  logic [5:0] held_count;
  logic held_owner;
  logic held_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ready <= 0;
      stalled = 0;
    end else begin
      // an offered group stays unchanged until it is taken
      if (stalled) begin
        checks++;
        if (!out_valid || out_llr != held_llr || out_count != held_count ||
            out_owner != held_owner || out_last != held_last)
          fail("output group changed or withdrawn while out_ready was low");
      end
      stalled = out_valid && !out_ready;
      held_llr = out_llr;
      held_count = out_count;
      held_owner = out_owner;
      held_last = out_last;

      if (out_valid && out_ready) begin
        if (first_out < 0) first_out = cycle;
        last_out = cycle;
        compare();
        next_out++;
      end else if (!out_valid && first_out >= 0 && next_out < groups.size()) begin
        out_bubbles++;
      end
      out_ready <= !random_percent(stall_percent);
    end
  end

  function automatic void compare();
    group_t g;
    int wrong;
    checks++;
    if (next_out >= groups.size()) begin
      fail($sformatf("output group %0d beyond the %0d sent", next_out, groups.size()));
      return;
    end
    g = groups[next_out];
    wrong = 0;
    if (out_count != g.llr_count || out_owner != g.owner || out_last != g.last) begin
      fail($sformatf(
           "group %0d: count %0d owner %0d last %0d, expected %0d %0d %0d",
           next_out,
           out_count,
           out_owner,
           out_last,
           g.llr_count,
           g.owner,
           g.last
           ));
      return;
    end
    for (int m = 0; m < int'(g.llr_count); m++) begin
      byte got;
      byte expected;
      got = out_llr[8*m+:8];
      expected = g.llr[8*m+:8];
      if (got != expected) begin
        if (wrong < 4)
          fail($sformatf(
               "group %0d (%0d symbols, b %0d, correction %0d) byte %0d: got %0d, expected %0d (symbol 0x%016h)",
               next_out,
               g.count,
               g.modulation + 1,
               g.correction,
               m,
               got,
               expected,
               g.symbols[64*(m/(2*(g.modulation+1)))+:64]
               ));
        wrong++;
      end
    end
  endfunction

  // Nothing comes out of reset
  always @(posedge clk) begin
    if (!rst_n) begin
      checks++;
      if (out_valid !== 1'b0) fail("out_valid not low during reset");
    end
  end

  initial begin
    longint span;
    real rate;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 30;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 30;
    rate_mode = $test$plusargs("rate");
    if (rate_mode) begin
      gap_percent   = 0;
      stall_percent = 0;
    end
    void'($urandom(seed));
    if (!load(vectors)) begin
      $display("FAIL dmp: no vectors");
      $finish;
    end
    max_cycles = 64 * longint'(groups.size()) + 2000;

    #0.2 rst_n = 0;
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1;

    fork
      wait (next_out >= groups.size());
      wait (cycle >= max_cycles);
    join_any
    repeat (20) @(posedge clk);
    if (next_out < groups.size())
      fail($sformatf(
           "watchdog: %0d of %0d groups out after %0d cycles", next_out, groups.size(), cycle));
    if (out_valid) fail("an output group beyond the last one sent");

    if (rate_mode) begin
      longint symbols = 0;
      foreach (groups[n]) symbols += groups[n].count;
      span = last_out - first_out + 1;
      rate = real'(symbols) / real'(span);
      $display(
          "rate: %0d symbols in %0d cycles from the first to the last output group = %.3f symbols per cycle (target 4), %0d input and %0d output bubbles",
          symbols, span, rate, in_bubbles, out_bubbles);
      checks++;
      if (in_bubbles != 0 || out_bubbles != 0 || rate < 4.0)
        fail($sformatf("rate %.3f symbols per cycle below 4 with out_ready high", rate));
    end

    if (checks == 0) $display("FAIL dmp seed=%0d: no checks", seed);
    else if (errors != 0)
      $display("FAIL dmp seed=%0d: %0d errors in %0d checks", seed, errors, checks);
    else
      $display(
          "PASS dmp seed=%0d: %0d groups bit-exact, %0d checks, %0d cycles",
          seed,
          groups.size(),
          checks,
          cycle
      );
    $finish;
  end

endmodule
