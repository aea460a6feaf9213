// Breaks each AXI4 rule of tf_axi_chk on purpose and expects the checker to report it
module tf_axi_chk_selftest;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = !clk;

  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [3:0] awid, bid, arid, rid, awcache, arcache;
  logic [39:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot, awuser, aruser;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awlock, arlock;
  logic [255:0] wdata, rdata;
  logic [31:0] wstrb;

  int checks;
  int failures;

  // One checker with every rule, one without the RREADY rule for the R hold case
  tf_axi_chk #(.QUIET(1)) u_chk (.*);

  tf_axi_chk #(
      .QUIET(1),
      .RREADY_ALWAYS(0)
  ) u_chk_loose (
      .*
  );

  task automatic idle();
    awvalid <= 0;
    wvalid <= 0;
    arvalid <= 0;
    bready <= 0;
    rready <= 0;
    awready <= 0;
    wready <= 0;
    arready <= 0;
    bvalid <= 0;
    rvalid <= 0;
    wlast <= 0;
    rlast <= 0;
    awid <= 0;
    arid <= 0;
    bid <= 0;
    rid <= 0;
    awaddr <= 40'h1000;
    araddr <= 40'h1000;
    awlen <= 0;
    arlen <= 0;
    awsize <= 5;
    arsize <= 5;
    awburst <= 1;
    arburst <= 1;
    awlock <= 0;
    arlock <= 0;
    awcache <= 4'b0011;
    arcache <= 4'b0011;
    awprot <= 0;
    arprot <= 0;
    awuser <= 0;
    aruser <= 0;
    wdata <= 0;
    wstrb <= '1;
    rdata <= 0;
    bresp <= 0;
    rresp <= 0;
  endtask

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic restart();
    idle();
    #0.3 rst_n = 0;
    cycles(2);
    rst_n <= 1;
    cycles(4);
  endtask

  // Runs one case and compares the checker's error count with the expectation
  task automatic expect_case(string name, bit violation, bit loose = 0);
    int count_before;
    int count_after;
    count_before = loose ? u_chk_loose.errors : u_chk.errors;

    run_case(name);
    cycles(3);
    count_after = loose ? u_chk_loose.errors : u_chk.errors;

    checks++;
    if ((count_after > count_before) != violation) begin
      failures++;
      $display("ERROR: case %s: %0d reports, expected %s", name, count_after - count_before,
               violation ? "at least one" : "none");
    end

    restart();
  endtask

  task automatic read_burst(int beats);
    arvalid <= 1;
    arlen   <= 8'(beats - 1);
    arready <= 1;
    rready  <= 1;
    cycles(1);
    arvalid <= 0;
    arready <= 0;
    for (int n = 0; n < beats; n++) begin
      rvalid <= 1;
      rlast  <= (n == beats - 1);
      rdata  <= 256'(n);
      cycles(1);
    end
    rvalid <= 0;
    rlast  <= 0;
    cycles(1);
    rready <= 0;
  endtask

  task automatic write_address(int beats);
    awvalid <= 1;
    awlen   <= 8'(beats - 1);
    awready <= 1;
    cycles(1);
    awvalid <= 0;
    awready <= 0;
  endtask

  task automatic run_case(string name);
    case (name)
      "clean": begin
        read_burst(2);
        write_address(2);
        wvalid <= 1;
        wready <= 1;
        cycles(1);
        wlast <= 1;
        cycles(1);
        wvalid <= 0;
        wlast  <= 0;
        bvalid <= 1;
        bready <= 1;
        cycles(1);
        bvalid <= 0;
        bready <= 0;
      end
      "aw dropped": begin
        awvalid <= 1;
        cycles(1);
        awvalid <= 0;
      end
      "ar address changed": begin
        arvalid <= 1;
        rready  <= 1;
        cycles(1);
        araddr <= 40'h2000;
        cycles(1);
        arready <= 1;
        cycles(1);
        arvalid <= 0;
        arready <= 0;
      end
      "w data changed": begin
        write_address(1);
        wvalid <= 1;
        wlast  <= 1;
        cycles(1);
        wdata <= 1;
        cycles(1);
        wready <= 1;
        cycles(1);
        wvalid <= 0;
        wready <= 0;
      end
      "burst of 17 beats": begin
        arvalid <= 1;
        arlen   <= 16;
        cycles(1);
        arvalid <= 0;
      end
      "burst across 4 KB": begin
        arvalid <= 1;
        araddr  <= 40'h0FE0;
        arlen   <= 1;
        cycles(1);
        arvalid <= 0;
      end
      "cache not 0011": begin
        awvalid <= 1;
        awcache <= 4'b0000;
        cycles(1);
        awvalid <= 0;
      end
      "narrow size": begin
        arvalid <= 1;
        arsize  <= 2;
        cycles(1);
        arvalid <= 0;
      end
      "early wlast": begin
        write_address(2);
        wvalid <= 1;
        wready <= 1;
        wlast  <= 1;
        cycles(1);
        wvalid <= 0;
        wlast  <= 0;
      end
      "missing wlast": begin
        write_address(1);
        wvalid <= 1;
        wready <= 1;
        cycles(1);
        wvalid <= 0;
      end
      "w before aw": begin
        wvalid <= 1;
        wready <= 1;
        wlast  <= 1;
        cycles(1);
        wvalid <= 0;
        wlast  <= 0;
      end
      "rready low with a read open": begin
        arvalid <= 1;
        arready <= 1;
        rready  <= 1;
        cycles(1);
        arvalid <= 0;
        rready  <= 0;
        cycles(2);
      end
      "valid in the reset hold": begin
        #0.3 rst_n = 0;
        cycles(2);
        rst_n   <= 1;
        arvalid <= 1;
        cycles(1);
        arvalid <= 0;
      end
      "b without a write": begin
        bvalid <= 1;
        bready <= 1;
        cycles(1);
        bvalid <= 0;
        bready <= 0;
      end
      "r without a read": begin
        rvalid <= 1;
        rready <= 1;
        rlast  <= 1;
        cycles(1);
        rvalid <= 0;
        rlast  <= 0;
      end
      "17 reads open": begin
        arvalid <= 1;
        arready <= 1;
        rready  <= 1;
        cycles(17);
        arvalid <= 0;
        arready <= 0;
      end
      "9 writes open": begin
        awvalid <= 1;
        awready <= 1;
        cycles(9);
        awvalid <= 0;
        awready <= 0;
      end
      "r dropped": begin
        arvalid <= 1;
        arready <= 1;
        cycles(1);
        arvalid <= 0;
        arready <= 0;
        rvalid  <= 1;
        rlast   <= 1;
        cycles(1);
        rvalid <= 0;
        rlast  <= 0;
      end
      default: $display("ERROR: unknown case %s", name);
    endcase
  endtask

  initial begin
    restart();

    expect_case("clean", 0);
    expect_case("aw dropped", 1);
    expect_case("ar address changed", 1);
    expect_case("w data changed", 1);
    expect_case("burst of 17 beats", 1);
    expect_case("burst across 4 KB", 1);
    expect_case("cache not 0011", 1);
    expect_case("narrow size", 1);
    expect_case("early wlast", 1);
    expect_case("missing wlast", 1);
    expect_case("w before aw", 1);
    expect_case("rready low with a read open", 1);
    expect_case("valid in the reset hold", 1);
    expect_case("b without a write", 1);
    expect_case("r without a read", 1);
    expect_case("17 reads open", 1);
    expect_case("9 writes open", 1);
    expect_case("r dropped", 1, 1);
    expect_case("clean", 0);

    if (failures == 0 && checks > 0) $display("PASS tf_axi_chk self-test: %0d cases", checks);
    else $display("FAIL tf_axi_chk self-test: %0d of %0d cases wrong", failures, checks);
    $finish;
  end

endmodule
