// tf_end_merge testbench
module tf_end_merge_tb;

  localparam int SOURCES = 3;
  localparam int REPORTS = 3000;

  bit clk = 0;
  bit rst_n = 0;
  always #1 clk = ~clk;

  int                    errors = 0;
  int                    seed;

  logic [   SOURCES-1:0] src_end_valid = '0;
  wire  [   SOURCES-1:0] src_end_ready;
  logic [ SOURCES*7-1:0] src_end_handle = '0;
  logic [ SOURCES*4-1:0] src_end_status = '0;
  logic [ SOURCES*5-1:0] src_end_half_iterations = '0;
  logic [SOURCES*32-1:0] src_end_cycles = '0;
  logic [SOURCES*32-1:0] src_end_used_cycles = '0;
  wire                   end_valid;
  logic                  end_ready = 0;
  wire  [           6:0] end_handle;
  wire  [           3:0] end_status;
  wire  [           4:0] end_half_iterations;
  wire  [          31:0] end_cycles;
  wire  [          31:0] end_used_cycles;

  tf_end_merge #(
      .SOURCES(SOURCES)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .src_end_valid          (src_end_valid),
      .src_end_ready          (src_end_ready),
      .src_end_handle         (src_end_handle),
      .src_end_status         (src_end_status),
      .src_end_half_iterations(src_end_half_iterations),
      .src_end_cycles         (src_end_cycles),
      .src_end_used_cycles    (src_end_used_cycles),
      .end_valid              (end_valid),
      .end_ready              (end_ready),
      .end_handle             (end_handle),
      .end_status             (end_status),
      .end_half_iterations    (end_half_iterations),
      .end_cycles             (end_cycles),
      .end_used_cycles        (end_used_cycles)
  );

  int sent[SOURCES];
  int received[SOURCES];
  int total = 0;

  // lone phase: one report from one source only, right after a reset
  bit lone_phase = 0;
  int lone_source = 0;
  bit lone_offered = 0;

  // A report carries its source in the status and its number in the cycles.
  // The other fields are set from both.
  always @(posedge clk) begin
    if (rst_n) begin
      if (end_valid && end_ready) begin
        automatic int source = int'(end_status);
        if (source >= SOURCES) begin
          $display("FAIL report from unknown source %0d", source);
          errors++;
        end else begin
          if (int'(end_cycles) != received[source] ||
              end_handle != 7'(end_cycles * 3 + source) || end_half_iterations != 5'(end_cycles) ||
              end_used_cycles != 32'(end_cycles * 7 + source)) begin
            $display("FAIL source %0d report %0d arrived as number %0d", source, received[source],
                     end_cycles);
            errors++;
          end
          received[source]++;
          total++;
        end
      end
      for (int source = 0; source < SOURCES; source++) begin
        if (src_end_valid[source] && src_end_ready[source]) begin
          src_end_valid[source] <= 1'b0;
          sent[source]++;
        end
        if ((!src_end_valid[source] || src_end_ready[source]) && sent[source] < REPORTS &&
            (lone_phase ? source == lone_source && !lone_offered : $urandom_range(
                0, 2
            ) == 0)) begin
          automatic int number = sent[source];
          if (lone_phase) lone_offered = 1;
          src_end_valid[source] <= 1'b1;
          src_end_handle[7*source+:7] <= 7'(number * 3 + source);
          src_end_status[4*source+:4] <= 4'(source);
          src_end_half_iterations[5*source+:5] <= 5'(number);
          src_end_cycles[32*source+:32] <= 32'(number);
          src_end_used_cycles[32*source+:32] <= 32'(number * 7 + source);
        end
      end
      end_ready <= $urandom_range(0, 3) != 0;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (3) @(posedge clk);

    // each source alone right after a reset
    for (int source = 0; source < SOURCES; source++) begin
      lone_source  = source;
      lone_offered = 0;
      lone_phase   = 1;
      @(negedge clk) rst_n = 1;
      repeat (40) @(posedge clk);
      if (received[source] != 1) begin
        $display("FAIL source %0d alone after a reset: %0d of 1 report arrived", source,
                 received[source]);
        errors++;
      end
      @(negedge clk) rst_n = 0;
      repeat (2) @(posedge clk);
    end
    lone_phase = 0;

    @(negedge clk) rst_n = 1;
    while (total < SOURCES * REPORTS && $time < 200000) @(posedge clk);
    for (int source = 0; source < SOURCES; source++) begin
      if (received[source] != REPORTS) begin
        $display("FAIL source %0d: %0d of %0d reports arrived", source, received[source], REPORTS);
        errors++;
      end
    end
    if (errors == 0) $display("PASS tf_end_merge seed %0d", seed);
    else $display("FAIL tf_end_merge: %0d errors", errors);
    $finish;
  end

endmodule
