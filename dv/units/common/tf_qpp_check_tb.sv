// tf_qpp_check against the model's verdicts

module tf_qpp_check_tb;

  localparam VECTORS_MAX = 16384;
  localparam CHECK_CYCLES_MAX = 400;

  reg            clk;
  reg            rst_n;
  reg            check_start;
  reg     [13:0] check_k;
  reg     [13:0] check_f1;
  reg     [13:0] check_f2;
  wire           check_busy;
  wire           check_done;
  wire           check_permutation;

  reg     [51:0] vectors           [VECTORS_MAX];
  integer        count;
  integer        errors;
  integer        longest;

  tf_qpp_check u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .check_start      (check_start),
      .check_k          (check_k),
      .check_f1         (check_f1),
      .check_f2         (check_f2),
      .check_busy       (check_busy),
      .check_done       (check_done),
      .check_permutation(check_permutation)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // A start is only given while idle
  property start_only_idle;
    @(posedge clk) disable iff (!rst_n) check_start |-> !check_busy;
  endproperty
  assert property (start_only_idle);

  task automatic run_one(input [51:0] vector);
    integer cycles;
    check_k  = vector[49:36];
    check_f1 = vector[33:20];
    check_f2 = vector[17:4];
    @(negedge clk);
    check_start = 1'b1;
    @(negedge clk);
    check_start = 1'b0;
    cycles = 0;
    while (!check_done) begin
      @(negedge clk);
      cycles = cycles + 1;
      if (cycles > CHECK_CYCLES_MAX) begin
        $display("FAIL tf_qpp_check: no verdict within %0d cycles for K %0d f1 %0d f2 %0d",
                 CHECK_CYCLES_MAX, check_k, check_f1, check_f2);
        $finish;
      end
    end
    if (cycles > longest) longest = cycles;
    if (check_permutation !== vector[0]) begin
      errors = errors + 1;
      if (errors <= 10)
        $display(
            "mismatch: K %0d f1 %0d f2 %0d verdict %b, model %b",
            check_k,
            check_f1,
            check_f2,
            check_permutation,
            vector[0]
        );
    end
  endtask

  initial begin
    string  path;
    integer index;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("FAIL tf_qpp_check: no +vectors file");
      $finish;
    end
    for (index = 0; index < VECTORS_MAX; index = index + 1) vectors[index] = '1;
    $readmemh(path, vectors);
    count = 0;
    while (count < VECTORS_MAX && vectors[count] != '1) count = count + 1;
    errors = 0;
    longest = 0;
    rst_n = 1'b0;
    check_start = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (index = 0; index < count; index = index + 1) run_one(vectors[index]);
    if (count < 4000) $display("FAIL tf_qpp_check: only %0d vectors read", count);
    else if (errors != 0) $display("FAIL tf_qpp_check: %0d of %0d verdicts wrong", errors, count);
    else $display("PASS tf_qpp_check: %0d pairs, longest check %0d cycles", count, longest);
    $finish;
  end

endmodule
