// tf_maxstar against a behavioural max*
`timescale 1ns / 1ps
module tb_maxstar;

  logic clk = 1'b0;
  logic [1:0] correction;
  logic [12:0] a13, b13;
  logic [14:0] a15, b15;
  logic [7:0] a8, b8;

  wire [12:0] mod13_comb, mod13_reg;
  wire [14:0] sig15_comb, sig15_reg;
  wire [7:0] mod8_comb, sig8_comb;

  int unsigned seed = 1;
  int checks = 0;
  int errors = 0;

  always #1 clk = ~clk;

  tf_maxstar #(
      .WIDTH(13),
      .MODULO(1),
      .REGISTERED(0)
  ) u_mod13_comb (
      .clk(clk),
      .enable(1'b1),
      .correction(correction),
      .a(a13),
      .b(b13),
      .result(mod13_comb)
  );

  tf_maxstar #(
      .WIDTH(13),
      .MODULO(1),
      .REGISTERED(1)
  ) u_mod13_reg (
      .clk(clk),
      .enable(1'b1),
      .correction(correction),
      .a(a13),
      .b(b13),
      .result(mod13_reg)
  );

  tf_maxstar #(
      .WIDTH(15),
      .MODULO(0),
      .REGISTERED(0)
  ) u_sig15_comb (
      .clk(clk),
      .enable(1'b1),
      .correction(correction),
      .a(a15),
      .b(b15),
      .result(sig15_comb)
  );

  tf_maxstar #(
      .WIDTH(15),
      .MODULO(0),
      .REGISTERED(1)
  ) u_sig15_reg (
      .clk(clk),
      .enable(1'b1),
      .correction(correction),
      .a(a15),
      .b(b15),
      .result(sig15_reg)
  );

  tf_maxstar #(
      .WIDTH(8),
      .MODULO(1),
      .REGISTERED(0)
  ) u_mod8_comb (
      .clk(clk),
      .enable(1'b1),
      .correction(correction),
      .a(a8),
      .b(b8),
      .result(mod8_comb)
  );

  tf_maxstar #(
      .WIDTH(8),
      .MODULO(0),
      .REGISTERED(0)
  ) u_sig8_comb (
      .clk(clk),
      .enable(1'b1),
      .correction(correction),
      .a(a8),
      .b(b8),
      .result(sig8_comb)
  );

  // Correction table, code 3 behaves as best fit
  function automatic int correction_of(int mode, int x);
    if (mode == 0) return 0;
    if (mode == 1) return (x <= 24) ? 8 : 0;
    if (x <= 22) return 10 - (x >>> 2) - (x >>> 4);
    if (x <= 57) return 4 - (x >>> 4);
    return 0;
  endfunction

  function automatic int wrap_signed(int value, int width);
    int span;
    int low;
    span = 1 << width;
    low  = value % span;
    if (low < 0) low += span;
    if (low >= span / 2) low -= span;
    return low;
  endfunction

  function automatic int expect_modulo(int mode, int x, int y, int width);
    int d;
    int larger;
    d = wrap_signed(x - y, width);
    larger = (d >= 0) ? x : y;
    return wrap_signed(larger + correction_of(mode, (d < 0) ? -d : d), width);
  endfunction

  function automatic int expect_signed(int mode, int x, int y);
    int larger;
    int d;
    d = x - y;
    larger = (x >= y) ? x : y;
    return larger + correction_of(mode, (d < 0) ? -d : d);
  endfunction

  task automatic compare(string name, int got, int want, int x, int y);
    checks++;
    if (got != want) begin
      errors++;
      if (errors <= 20)
        $display(
            "mismatch %s correction %0d a %0d b %0d got %0d want %0d",
            name,
            correction,
            x,
            y,
            got,
            want
        );
    end
  endtask

  // One pair per cycle, registered results checked a cycle later
  bit held_valid = 1'b0;

  task automatic apply(int x13, int y13, int x15, int y15, int x8, int y8);
    a13 = x13[12:0];
    b13 = y13[12:0];
    a15 = x15[14:0];
    b15 = y15[14:0];
    a8  = x8[7:0];
    b8  = y8[7:0];
    #0.5;
    compare("mod13", wrap_signed(int'(mod13_comb), 13), expect_modulo(int'(correction), x13, y13, 13
            ), x13, y13);
    compare("sig15", wrap_signed(int'(sig15_comb), 15), expect_signed(int'(correction), x15, y15),
            x15, y15);
    compare("mod8", wrap_signed(int'(mod8_comb), 8), expect_modulo(int'(correction), x8, y8, 8), x8,
            y8);
    if (expect_signed(int'(correction), x8, y8) <= 127)
      compare("sig8", wrap_signed(int'(sig8_comb), 8), expect_signed(int'(correction), x8, y8), x8,
              y8);
    @(posedge clk);
    #0.1;
    if (held_valid) begin
      compare("mod13_reg", wrap_signed(int'(mod13_reg), 13), expect_modulo(
              int'(correction), x13, y13, 13), x13, y13);
      compare("sig15_reg", wrap_signed(int'(sig15_reg), 15), expect_signed(
              int'(correction), x15, y15), x15, y15);
    end
    held_valid = 1'b1;
  endtask

  function automatic int random_in(int low, int high);
    return low + int'($urandom() % (high - low + 1));
  endfunction

  // Distances where the corrections change, and their neighbours
  int edges[] = '{
      0,
      1,
      2,
      3,
      4,
      15,
      16,
      17,
      21,
      22,
      23,
      24,
      25,
      26,
      31,
      32,
      56,
      57,
      58,
      59,
      63,
      64,
      65,
      127,
      128
  };

  initial begin
    int x, y, d;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else void'($urandom(seed));
    correction = 2'd0;
    a13 = '0;
    b13 = '0;
    a15 = '0;
    b15 = '0;
    a8 = '0;
    b8 = '0;

    for (int mode = 0; mode < 4; mode++) begin
      correction = mode[1:0];
      held_valid = 1'b0;

      // 8-bit widths, every pair
      for (x = -128; x < 128; x++) begin
        for (y = -128; y < 128; y++) begin
          apply(random_in(-4096, 4095), random_in(-4096, 4095), random_in(-16384, 16372), random_in(
                -16384, 16372), x, y);
        end
      end

      // 13-bit wrapped, every difference from a few bases
      for (d = -4096; d < 4096; d++) begin
        for (int trial = 0; trial < 4; trial++) begin
          x = random_in(-4096, 4095);
          y = wrap_signed(x - d, 13);
          apply(x, y, random_in(-16384, 16372), random_in(-16384, 16372), 0, 0);
        end
      end

      // 15-bit signed, every difference that keeps the result in range
      for (d = -32757; d <= 32757; d++) begin
        int low;
        int high;
        low = (d >= 0) ? -16384 + d : -16384;
        high = (d >= 0) ? 16373 : 16373 + d;
        x = random_in(low, high);
        y = x - d;
        apply(random_in(-4096, 4095), random_in(-4096, 4095), x, y, 0, 0);
      end

      // Edge distances from every base, both signs
      foreach (edges[e]) begin
        for (x = -4096; x < 4096; x += 3) begin
          apply(x, wrap_signed(x - edges[e], 13), 3 * x, 3 * x + edges[e], 0, 0);
          apply(wrap_signed(x - edges[e], 13), x, 3 * x + edges[e], 3 * x, 0, 0);
        end
      end
    end

    if (errors == 0 && checks > 0) $display("PASS tb_maxstar %0d checks", checks);
    else $display("FAIL tb_maxstar %0d of %0d checks", errors, checks);
    $finish;
  end

endmodule
