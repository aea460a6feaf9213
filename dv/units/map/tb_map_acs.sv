// Both ACS directions against pair vectors from the model, with random
// stalls. A pair's branch inputs go in at enabled cycle n, its source vector
// at n + 1 and its results are checked at n + 3. Stalled cycles carry random
// inputs, which the design must ignore.
module tb_map_acs;

  localparam WORD_BITS = 872;
  localparam PAIRS_MAX = 8192;
  localparam MW = 13;
  localparam VECTOR_BITS = 208;

  // word fields, most significant first
  localparam EXPECT_METRICS_LSB = 0;
  localparam EXPECT_MID_LSB = EXPECT_METRICS_LSB + VECTOR_BITS;
  localparam EXPECT_IN_LSB = EXPECT_MID_LSB + VECTOR_BITS;
  localparam INIT_METRICS_LSB = EXPECT_IN_LSB + VECTOR_BITS;
  localparam INIT_LSB = INIT_METRICS_LSB + VECTOR_BITS;
  localparam SECOND_B_LSB = INIT_LSB + 1;
  localparam SECOND_A_LSB = SECOND_B_LSB + 8;
  localparam FIRST_B_LSB = SECOND_A_LSB + 10;
  localparam FIRST_A_LSB = FIRST_B_LSB + 8;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg [WORD_BITS-1:0] forward_words[0:PAIRS_MAX-1];
  reg [WORD_BITS-1:0] backward_words[0:PAIRS_MAX-1];

  reg enable;
  reg code;
  reg [1:0] correction;

  // one stimulus set per direction
  reg [9:0] first_a[0:1];
  reg [7:0] first_b[0:1];
  reg [9:0] second_a[0:1];
  reg [7:0] second_b[0:1];
  reg init[0:1];
  reg [VECTOR_BITS-1:0] init_metrics[0:1];
  wire [VECTOR_BITS-1:0] metrics_in[0:1];
  wire [VECTOR_BITS-1:0] metrics_mid[0:1];
  wire [VECTOR_BITS-1:0] metrics[0:1];

  tf_map_acs #(
      .BACKWARD(0)
  ) u_forward (
      .clk(clk),
      .enable(enable),
      .code(code),
      .correction(correction),
      .first_a(first_a[0]),
      .first_b(first_b[0]),
      .second_a(second_a[0]),
      .second_b(second_b[0]),
      .init(init[0]),
      .init_metrics(init_metrics[0]),
      .metrics_in(metrics_in[0]),
      .metrics_mid(metrics_mid[0]),
      .metrics(metrics[0])
  );

  tf_map_acs #(
      .BACKWARD(1)
  ) u_backward (
      .clk(clk),
      .enable(enable),
      .code(code),
      .correction(correction),
      .first_a(first_a[1]),
      .first_b(first_b[1]),
      .second_a(second_a[1]),
      .second_b(second_b[1]),
      .init(init[1]),
      .init_metrics(init_metrics[1]),
      .metrics_in(metrics_in[1]),
      .metrics_mid(metrics_mid[1]),
      .metrics(metrics[1])
  );

  integer pairs;
  integer stall_percent;
  integer seed;
  integer cycle;
  integer enabled;
  integer errors;
  integer checks;
  integer watchdog;
  integer states;
  reg [VECTOR_BITS-1:0] state_mask;

  function automatic [WORD_BITS-1:0] pair_word(input integer direction, input integer index);
    pair_word = direction ? backward_words[index] : forward_words[index];
  endfunction

  function automatic [VECTOR_BITS-1:0] random_vector();
    reg [VECTOR_BITS-1:0] value;
    for (int part = 0; part < VECTOR_BITS; part += 32) begin
      value = {value[VECTOR_BITS-33:0], $urandom()};
    end
    random_vector = value;
  endfunction

  // inputs of enabled cycle n, or random ones in a stalled cycle
  task automatic drive(input integer direction, input bit active, input integer n);
    reg [WORD_BITS-1:0] word;
    first_a[direction] = $urandom();
    first_b[direction] = $urandom();
    second_a[direction] = $urandom();
    second_b[direction] = $urandom();
    init[direction] = $urandom();
    init_metrics[direction] = random_vector();
    if (active && n < pairs) begin
      word = pair_word(direction, n);
      first_a[direction] = word[FIRST_A_LSB+:10];
      first_b[direction] = word[FIRST_B_LSB+:8];
      second_a[direction] = word[SECOND_A_LSB+:10];
      second_b[direction] = word[SECOND_B_LSB+:8];
    end
    if (active && n >= 1 && n <= pairs) begin
      word = pair_word(direction, n - 1);
      init[direction] = word[INIT_LSB];
      init_metrics[direction] = word[INIT_METRICS_LSB+:VECTOR_BITS];
    end
  endtask

  task automatic compare(input integer direction, input string name, input integer index,
                         input [VECTOR_BITS-1:0] seen, input [VECTOR_BITS-1:0] expected);
    checks = checks + 1;
    if ((seen & state_mask) !== (expected & state_mask)) begin
      errors = errors + 1;
      if (errors <= 10) begin
        for (int state = 0; state < states; state++) begin
          if (seen[MW*state+:MW] !== expected[MW*state+:MW]) begin
            $display("mismatch %s %s pair %0d state %0d: got %0d, expected %0d",
                     direction ? "backward" : "forward", name, index, state, seen[MW*state+:MW],
                     expected[MW*state+:MW]);
          end
        end
      end
    end
  endtask

  task automatic check(input integer direction, input integer n);
    reg [WORD_BITS-1:0] word;
    if (n >= 1 && n <= pairs) begin
      word = pair_word(direction, n - 1);
      compare(direction, "metrics_in", n - 1, metrics_in[direction],
              word[EXPECT_IN_LSB+:VECTOR_BITS]);
    end
    if (n >= 3 && n < pairs + 3) begin
      word = pair_word(direction, n - 3);
      compare(direction, "metrics_mid", n - 3, metrics_mid[direction],
              word[EXPECT_MID_LSB+:VECTOR_BITS]);
      compare(direction, "metrics", n - 3, metrics[direction],
              word[EXPECT_METRICS_LSB+:VECTOR_BITS]);
    end
  endtask

  initial begin
    string  vectors;
    integer code_value;
    integer correction_value;
    if (!$value$plusargs(
            "vectors=%s", vectors
        ) || !$value$plusargs(
            "pairs=%d", pairs
        ) || !$value$plusargs(
            "code=%d", code_value
        ) || !$value$plusargs(
            "correction=%d", correction_value
        )) begin
      $display("FAIL tb_map_acs: needs +vectors, +pairs, +code and +correction");
      $finish;
    end
    if (pairs < 1 || pairs > PAIRS_MAX) begin
      $display("FAIL tb_map_acs: +pairs=%0d out of range", pairs);
      $finish;
    end
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    forward_words[pairs-1]  = 'x;
    backward_words[pairs-1] = 'x;
    $readmemh({vectors, "/forward.hex"}, forward_words, 0, pairs - 1);
    $readmemh({vectors, "/backward.hex"}, backward_words, 0, pairs - 1);
    if ($isunknown(forward_words[pairs-1]) || $isunknown(backward_words[pairs-1])) begin
      $display("FAIL tb_map_acs: fewer than %0d pairs in %s", pairs, vectors);
      $finish;
    end

    code = code_value[0];
    correction = correction_value[1:0];
    states = code ? 16 : 8;
    state_mask = '0;
    for (int state = 0; state < states; state++) state_mask[MW*state+:MW] = {MW{1'b1}};

    errors   = 0;
    checks   = 0;
    enabled  = 0;
    watchdog = 20 * (pairs + 3) + 1000;
    for (cycle = 0; enabled < pairs + 3; cycle++) begin
      if (cycle >= watchdog) begin
        $display("FAIL tb_map_acs: watchdog after %0d cycles", cycle);
        $finish;
      end
      @(posedge clk);
      #1;
      enable = ($urandom_range(99) >= stall_percent);
      drive(0, enable, enabled);
      drive(1, enable, enabled);
      @(negedge clk);
      if (enable) begin
        check(0, enabled);
        check(1, enabled);
        enabled = enabled + 1;
      end
    end

    if (errors == 0 && checks == 6 * pairs) begin
      $display("PASS tb_map_acs: %0d pairs each way, code %0d, correction %0d, %0d cycles", pairs,
               code, correction, cycle);
    end else begin
      $display("FAIL tb_map_acs: %0d of %0d checks failed (%0d expected)", errors, checks,
               6 * pairs);
    end
    $finish;
  end

endmodule
