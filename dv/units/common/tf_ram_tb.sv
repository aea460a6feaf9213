// RAM wrappers against array models

module tf_ram_tb;

  localparam WIDTH_1RW = 13;
  localparam DEPTH_1RW = 40;
  localparam WIDTH_1R1W = 9;
  localparam DEPTH_1R1W = 24;
  localparam ADDR_1RW = $clog2(DEPTH_1RW);
  localparam ADDR_1R1W = $clog2(DEPTH_1R1W);
  localparam CYCLES = 20000;
  localparam WATCHDOG_CYCLES = 50000;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  // power-on reset, asserted before the first edge
  initial rst_n = 1'b0;
  always #5 clk = ~clk;

  // single port
  reg                          enable;
  reg                          write_enable;
  reg  [$clog2(DEPTH_1RW)-1:0] address;
  reg  [        WIDTH_1RW-1:0] write_data;
  wire [        WIDTH_1RW-1:0] read_data;

  tf_ram_1rw #(
      .WIDTH(WIDTH_1RW),
      .DEPTH(DEPTH_1RW)
  ) u_ram_1rw (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .write_enable(write_enable),
      .address     (address),
      .write_data  (write_data),
      .read_data   (read_data)
  );

  // one read and one write port
  reg                           port_write_enable;
  reg  [$clog2(DEPTH_1R1W)-1:0] port_write_address;
  reg  [        WIDTH_1R1W-1:0] port_write_data;
  reg                           port_read_enable;
  reg  [$clog2(DEPTH_1R1W)-1:0] port_read_address;
  wire [        WIDTH_1R1W-1:0] port_read_data;

  tf_ram_1r1w #(
      .WIDTH(WIDTH_1R1W),
      .DEPTH(DEPTH_1R1W)
  ) u_ram_1r1w (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (port_write_enable),
      .write_address(port_write_address),
      .write_data   (port_write_data),
      .read_enable  (port_read_enable),
      .read_address (port_read_address),
      .read_data    (port_read_data)
  );

  // models
  logic [WIDTH_1RW-1:0] model_1rw[DEPTH_1RW];
  logic [WIDTH_1R1W-1:0] model_1r1w[DEPTH_1R1W];
  logic [WIDTH_1RW-1:0] expected_1rw;
  logic [WIDTH_1R1W-1:0] expected_1r1w;
  bit known_1rw;
  bit known_1r1w;
  int errors;
  int reads_1rw;
  int reads_1r1w;
  int holds_1rw;
  int holds_1r1w;

  function automatic int pick(int limit);
    return int'($urandom_range(limit - 1));
  endfunction

  initial begin : stimulus
    int cycle;
    bit read_1rw;
    bit read_1r1w;

    void'($urandom(7));
    errors = 0;
    enable = 1'b0;
    write_enable = 1'b0;
    address = '0;
    write_data = '0;
    port_write_enable = 1'b0;
    port_write_address = '0;
    port_write_data = '0;
    port_read_enable = 1'b0;
    port_read_address = '0;
    known_1rw = 1'b0;
    known_1r1w = 1'b0;

    // reset with both RAMs idle
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // fill both arrays so every read has a defined answer
    for (int index = 0; index < DEPTH_1RW; index++) begin
      @(negedge clk);
      enable = 1'b1;
      write_enable = 1'b1;
      address = index[$bits(address)-1:0];
      write_data = WIDTH_1RW'($urandom);
      model_1rw[index] = write_data;
    end
    for (int index = 0; index < DEPTH_1R1W; index++) begin
      @(negedge clk);
      enable = 1'b0;
      port_write_enable = 1'b1;
      port_write_address = index[$bits(port_write_address)-1:0];
      port_write_data = WIDTH_1R1W'($urandom);
      model_1r1w[index] = port_write_data;
    end

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // read data against the last read, held while no read is issued
      if (known_1rw && read_data !== expected_1rw) begin
        errors++;
        if (errors <= 10)
          $display(
              "FAIL tf_ram_1rw read_data %h, expected %h at %0t", read_data, expected_1rw, $time
          );
      end
      if (known_1r1w && port_read_data !== expected_1r1w) begin
        errors++;
        if (errors <= 10)
          $display(
              "FAIL tf_ram_1r1w read_data %h, expected %h at %0t",
              port_read_data,
              expected_1r1w,
              $time
          );
      end
      if (read_1rw) reads_1rw++;
      else if (known_1rw) holds_1rw++;
      if (read_1r1w) reads_1r1w++;
      else if (known_1r1w) holds_1r1w++;

      enable = (pick(100) < 70);
      write_enable = (pick(100) < 40);
      address = ADDR_1RW'(pick(DEPTH_1RW));
      write_data = WIDTH_1RW'($urandom);
      read_1rw = enable && !write_enable;
      if (read_1rw) begin
        expected_1rw = model_1rw[address];
        known_1rw = 1'b1;
      end
      if (enable && write_enable) model_1rw[address] = write_data;

      // same-address read and write is undefined, so the test never issues it
      port_write_enable = (pick(100) < 50);
      port_write_address = ADDR_1R1W'(pick(DEPTH_1R1W));
      port_write_data = WIDTH_1R1W'($urandom);
      port_read_enable = (pick(100) < 50);
      port_read_address = ADDR_1R1W'(pick(DEPTH_1R1W));
      if (port_write_enable && port_read_enable && port_read_address == port_write_address) begin
        port_read_address = (port_read_address == DEPTH_1R1W - 1) ? '0 : port_read_address + 1'b1;
      end
      read_1r1w = port_read_enable;
      if (read_1r1w) begin
        expected_1r1w = model_1r1w[port_read_address];
        known_1r1w = 1'b1;
      end
      if (port_write_enable) model_1r1w[port_write_address] = port_write_data;
    end

    if (reads_1rw < 1000 || holds_1rw < 1000 || reads_1r1w < 1000 || holds_1r1w < 1000) begin
      errors++;
      $display("FAIL tf_ram too few reads or holds checked");
    end
    $display("tf_ram_1rw: %0d reads, %0d holds; tf_ram_1r1w: %0d reads, %0d holds; %0d errors",
             reads_1rw, holds_1rw, reads_1r1w, holds_1r1w, errors);
    if (errors == 0) $display("PASS tf_ram");
    else $display("FAIL tf_ram with %0d errors", errors);
    $finish;
  end

  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tf_ram watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

endmodule
