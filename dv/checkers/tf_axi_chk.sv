// Protocol rules for the AXI4 master and the AXI4-Lite slave of Toile-FEC
module tf_axi_chk #(
    parameter LITE = 0,
    parameter DUT_IS_MASTER = 1,
    parameter ADDR_WIDTH = 40,
    parameter DATA_WIDTH = 256,
    parameter ID_WIDTH = 4,
    parameter USER_WIDTH = 3,
    parameter MAX_READS = 16,
    parameter MAX_WRITES = 8,
    parameter RREADY_ALWAYS = 1,
    parameter RESET_HOLD_CYCLES = 2,
    parameter QUIET = 0
) (
    input clk,
    input rst_n,

    input                  awvalid,
    input                  awready,
    input [  ID_WIDTH-1:0] awid,
    input [ADDR_WIDTH-1:0] awaddr,
    input [           7:0] awlen,
    input [           2:0] awsize,
    input [           1:0] awburst,
    input                  awlock,
    input [           3:0] awcache,
    input [           2:0] awprot,
    input [USER_WIDTH-1:0] awuser,

    input                    wvalid,
    input                    wready,
    input [  DATA_WIDTH-1:0] wdata,
    input [DATA_WIDTH/8-1:0] wstrb,
    input                    wlast,

    input                bvalid,
    input                bready,
    input [ID_WIDTH-1:0] bid,
    input [         1:0] bresp,

    input                  arvalid,
    input                  arready,
    input [  ID_WIDTH-1:0] arid,
    input [ADDR_WIDTH-1:0] araddr,
    input [           7:0] arlen,
    input [           2:0] arsize,
    input [           1:0] arburst,
    input                  arlock,
    input [           3:0] arcache,
    input [           2:0] arprot,
    input [USER_WIDTH-1:0] aruser,

    input                  rvalid,
    input                  rready,
    input [  ID_WIDTH-1:0] rid,
    input [DATA_WIDTH-1:0] rdata,
    input [           1:0] rresp,
    input                  rlast
);

  int errors;

  // QUIET reports with $display, for a testbench that provokes violations on purpose
  function automatic void report(string message);
    errors++;
    if (QUIET) $display("tf_axi_chk: %s", message);
    else $error("%s", message);
  endfunction

  wire aw_fire = awvalid && awready;
  wire w_fire = wvalid && wready;
  wire b_fire = bvalid && bready;
  wire ar_fire = arvalid && arready;
  wire r_fire = rvalid && rready;

  // reset hold window
  int  released_cycles;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) released_cycles <= 0;
    else if (released_cycles <= RESET_HOLD_CYCLES) released_cycles <= released_cycles + 1;
  end

  wire in_hold = !rst_n || released_cycles < RESET_HOLD_CYCLES;
  wire dut_handshake_out = DUT_IS_MASTER ? (awvalid || wvalid || arvalid || bready || rready)
                                         : (awready || wready || arready || bvalid || rvalid);

  a_reset_quiet :
  assert property (@(posedge clk) in_hold |-> !dut_handshake_out)
  else begin
    report($sformatf(
           "valid or ready output high during reset or the %0d cycles after it", RESET_HOLD_CYCLES
           ));
  end

  // valid held until ready, payload stable meanwhile
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awuser}
  ))
  else begin
    report("AW dropped or changed before its handshake");
  end

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else begin
    report("W dropped or changed before its handshake");
  end

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else begin
    report("B dropped or changed before its handshake");
  end

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, aruser}
  ))
  else begin
    report("AR dropped or changed before its handshake");
  end

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else begin
    report("R dropped or changed before its handshake");
  end

  // burst attributes of the master
  function automatic bit burst_ok(input [ADDR_WIDTH-1:0] addr, input [7:0] len, input [2:0] size,
                                  input [1:0] burst, input lock, input [3:0] cache,
                                  input [2:0] prot);
    longint last_byte;
    last_byte = longint'(addr[11:0]) + (longint'(len) + 1) * (DATA_WIDTH / 8) - 1;
    return burst == 2'b01 && size == 3'($clog2(
        DATA_WIDTH / 8
    )) && len <= 8'd15 && !lock && cache == 4'b0011 && prot == 3'b000 && addr[4:0] == 5'd0 &&
        last_byte < 4096;
  endfunction

  if (!LITE) begin : g_burst
    a_aw_burst :
    assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> burst_ok(
        awaddr, awlen, awsize, awburst, awlock, awcache, awprot
    ))
    else begin
      report($sformatf(
             "AW burst not allowed: addr %h len %0d size %0d burst %0d lock %0d cache %h prot %0d",
             awaddr,
             awlen,
             awsize,
             awburst,
             awlock,
             awcache,
             awprot
             ));
    end

    a_ar_burst :
    assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> burst_ok(
        araddr, arlen, arsize, arburst, arlock, arcache, arprot
    ))
    else begin
      report($sformatf(
             "AR burst not allowed: addr %h len %0d size %0d burst %0d lock %0d cache %h prot %0d",
             araddr,
             arlen,
             arsize,
             arburst,
             arlock,
             arcache,
             arprot
             ));
    end
  end

  // write bursts in flight
  int aw_lengths  [$];
  int w_beat;
  int reads_open;
  int writes_open;
  int lite_aw;
  int lite_w;
  bit aw_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lengths.delete();
      w_beat <= 0;
      reads_open <= 0;
      writes_open <= 0;
      lite_aw <= 0;
      lite_w <= 0;
      aw_pending <= 0;
    end else begin
      int reads_next;
      int writes_next;

      // W data follows its address, so AW is queued once it is first offered
      if (!LITE && awvalid && !aw_pending) aw_lengths.push_back(int'(awlen));
      aw_pending <= awvalid && !awready;

      if (!LITE && w_fire) begin
        if (aw_lengths.size() == 0) begin
          report("W beat offered before the address of its burst");
        end else begin
          if (wlast != (w_beat == aw_lengths[0])) begin
            report($sformatf(
                   "WLAST %0d on beat %0d of a %0d-beat burst", wlast, w_beat, aw_lengths[0] + 1));
          end
          if (w_beat == aw_lengths[0]) begin
            void'(aw_lengths.pop_front());
            w_beat <= 0;
          end else begin
            w_beat <= w_beat + 1;
          end
        end
      end

      // outstanding bursts and responses without a request
      reads_next  = reads_open + int'(ar_fire) - int'(r_fire && (LITE || rlast));
      writes_next = writes_open + int'(aw_fire) - int'(b_fire);
      if (r_fire && reads_open == 0) begin
        report("R beat without an outstanding read");
      end
      if (b_fire && writes_open == 0) begin
        report("B response without an outstanding write");
      end
      if (!LITE && DUT_IS_MASTER && reads_next > MAX_READS) begin
        report($sformatf("%0d read bursts outstanding, at most %0d allowed", reads_next, MAX_READS
               ));
      end
      if (!LITE && DUT_IS_MASTER && writes_next > MAX_WRITES) begin
        report($sformatf(
               "%0d write bursts outstanding, at most %0d allowed", writes_next, MAX_WRITES));
      end
      reads_open  <= reads_next;
      writes_open <= writes_next;

      // AXI4-Lite answers a write only after both its address and data
      if (LITE) begin
        if (b_fire && (lite_aw == 0 || lite_w == 0)) begin
          report("B response before both the write address and data");
        end
        lite_aw <= lite_aw + int'(aw_fire) - int'(b_fire);
        lite_w  <= lite_w + int'(w_fire) - int'(b_fire);
      end
    end
  end

  if (!LITE && DUT_IS_MASTER && RREADY_ALWAYS) begin : g_rready
    a_rready_high :
    assert property (@(posedge clk) disable iff (!rst_n) (reads_open != 0) |-> rready)
    else begin
      report($sformatf("RREADY low while %0d read bursts are outstanding", reads_open));
    end
  end

endmodule
