// tf_fifo against a queue model

module tf_fifo_harness #(
    parameter WIDTH  = 8,
    parameter DEPTH  = 4,
    parameter CYCLES = 20000,
    parameter SEED   = 1
) (
    input          clk,
    input          rst_n,
    output reg     done,
    output integer errors
);

  localparam COUNT_WIDTH = $clog2(DEPTH + 1);

  reg                    clear;
  reg                    in_valid;
  wire                   in_ready;
  reg  [      WIDTH-1:0] in_data;
  wire                   out_valid;
  reg                    out_ready;
  wire [      WIDTH-1:0] out_data;
  wire [COUNT_WIDTH-1:0] count;

  tf_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // xorshift32, so the stimulus does not depend on the simulator
  reg [31:0] random_state;

  function automatic [31:0] next_random(input [31:0] state);
    reg [31:0] value;
    begin
      value = state;
      value = value ^ (value << 13);
      value = value ^ (value >> 17);
      value = value ^ (value << 5);
      next_random = value;
    end
  endfunction

  task automatic draw(output [31:0] value);
    begin
      random_state = next_random(random_state);
      value = random_state;
    end
  endtask

  task automatic fail(input string message);
    begin
      errors = errors + 1;
      if (errors <= 10) $display("FAIL tf_fifo depth %0d: %s at %0t", DEPTH, message, $time);
    end
  endtask

  logic [WIDTH-1:0] model[$];
  integer pushes;
  integer pops;
  integer both;
  integer full_cycles;
  integer empty_cycles;
  integer clears;

  initial begin : stimulus
    integer cycle;
    integer push_percent;
    integer pop_percent;
    reg [31:0] value;

    done = 1'b0;
    errors = 0;
    pushes = 0;
    pops = 0;
    both = 0;
    full_cycles = 0;
    empty_cycles = 0;
    clears = 0;
    random_state = 32'h9e37_79b9 ^ SEED;
    clear = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    push_percent = 50;
    pop_percent = 50;

    @(posedge rst_n);
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);

      // outputs against the model
      if (32'(count) !== model.size()) fail($sformatf("count %0d, model %0d", count, model.size()));
      if (in_ready !== (model.size() < DEPTH)) fail($sformatf("in_ready %b", in_ready));
      if (out_valid !== (model.size() > 0)) fail($sformatf("out_valid %b", out_valid));
      if (model.size() > 0 && out_data !== model[0]) begin
        fail($sformatf("out_data %h, expected %h", out_data, model[0]));
      end
      if (model.size() == DEPTH) full_cycles = full_cycles + 1;
      if (model.size() == 0) empty_cycles = empty_cycles + 1;

      // traffic mix changes every 200 cycles, from filling to draining
      if (cycle % 200 == 0) begin
        draw(value);
        case (value % 5)
          0: begin
            push_percent = 90;
            pop_percent  = 20;
          end
          1: begin
            push_percent = 20;
            pop_percent  = 90;
          end
          2: begin
            push_percent = 100;
            pop_percent  = 100;
          end
          default: begin
            push_percent = 50;
            pop_percent  = 50;
          end
        endcase
      end

      draw(value);
      clear = (value % 97 == 0);
      draw(value);
      in_valid = (value % 100 < push_percent);
      draw(value);
      in_data = value[WIDTH-1:0];
      draw(value);
      out_ready = (value % 100 < pop_percent);

      // model update for the coming edge
      if (clear) begin
        model.delete();
        clears = clears + 1;
      end else begin
        if (out_valid && out_ready) begin
          void'(model.pop_front());
          pops = pops + 1;
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
          pushes = pushes + 1;
        end
        if (in_valid && in_ready && out_valid && out_ready) both = both + 1;
      end
    end

    // every case must have been reached
    if (full_cycles < 50) fail($sformatf("full only %0d cycles", full_cycles));
    if (empty_cycles < 50) fail($sformatf("empty only %0d cycles", empty_cycles));
    if (clears < 20) fail($sformatf("only %0d clears", clears));
    if (DEPTH > 1 && both < 100) fail($sformatf("push with pop only %0d times", both));
    $display(
        "tf_fifo depth %0d width %0d: %0d pushes, %0d pops, %0d both, %0d full, %0d empty, %0d clears, %0d errors",
        DEPTH, WIDTH, pushes, pops, both, full_cycles, empty_cycles, clears, errors);
    done = 1'b1;
  end

endmodule

module tf_fifo_tb;

  localparam WATCHDOG_CYCLES = 100000;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  // power-on reset, asserted before the first edge
  initial rst_n = 1'b0;
  wire [5:0] done;
  integer errors[6];

  always #5 clk = ~clk;

  tf_fifo_harness #(
      .WIDTH(8),
      .DEPTH(1),
      .SEED (1)
  ) u_depth1 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[0]),
      .errors(errors[0])
  );
  tf_fifo_harness #(
      .WIDTH(1),
      .DEPTH(2),
      .SEED (2)
  ) u_depth2 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[1]),
      .errors(errors[1])
  );
  tf_fifo_harness #(
      .WIDTH(13),
      .DEPTH(3),
      .SEED (3)
  ) u_depth3 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[2]),
      .errors(errors[2])
  );
  tf_fifo_harness #(
      .WIDTH(8),
      .DEPTH(4),
      .SEED (4)
  ) u_depth4 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[3]),
      .errors(errors[3])
  );
  tf_fifo_harness #(
      .WIDTH(32),
      .DEPTH(5),
      .SEED (5)
  ) u_depth5 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[4]),
      .errors(errors[4])
  );
  tf_fifo_harness #(
      .WIDTH(8),
      .DEPTH(8),
      .SEED (6)
  ) u_depth8 (
      .clk(clk),
      .rst_n(rst_n),
      .done(done[5]),
      .errors(errors[5])
  );

  initial begin : control
    integer total;
    integer index;

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    fork
      wait (&done);
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $display("FAIL tf_fifo watchdog after %0d cycles", WATCHDOG_CYCLES);
        $fatal(1, "watchdog");
      end
    join_any

    total = 0;
    for (index = 0; index < 6; index = index + 1) total = total + errors[index];
    if (total == 0) $display("PASS tf_fifo");
    else $display("FAIL tf_fifo with %0d errors", total);
    $finish;
  end

endmodule
