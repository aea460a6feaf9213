// AXI4-Lite master for the register port, one read and one write at a time
module tf_axil_master (
    input clk,
    input rst_n,

    output logic        awvalid,
    input               awready,
    output logic [15:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        wvalid,
    input               wready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    input               bvalid,
    output logic        bready,
    input        [ 1:0] bresp,
    output logic        arvalid,
    input               arready,
    output logic [15:0] araddr,
    output logic [ 2:0] arprot,
    input               rvalid,
    output logic        rready,
    input        [31:0] rdata,
    input        [ 1:0] rresp
);

  import tf_tb_pkg::*;

  int response_stall_percent = 0;
  // Cycles a transfer may wait for one handshake before the master gives up on it
  int handshake_limit = 20000;
  longint cycle;
  bit debug = $test$plusargs("axil_debug");
  longint last_read_accept;
  longint last_write_accept;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    awvalid = 0;
    wvalid  = 0;
    bready  = 0;
    arvalid = 0;
    rready  = 0;
    awaddr  = 0;
    araddr  = 0;
    awprot  = 0;
    arprot  = 0;
    wdata   = 0;
    wstrb   = 0;
  end

  semaphore write_lock = new(1);
  semaphore read_lock = new(1);

  // Each channel has its own lock, so a read and a write can start in the same
  // cycle. A request cut by rst_n returns with answered 0.
  task automatic write_raw(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp, output bit answered);
    bit address_done, data_done;
    int waited;
    write_lock.get(1);
    resp = 2'b00;
    answered = 0;

    awaddr  <= addr;
    awprot  <= 3'b000;
    awvalid <= 1;
    wdata   <= data;
    wstrb   <= strb;
    wvalid  <= 1;
    address_done = 0;
    data_done = 0;
    waited = 0;

    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (!rst_n) break;
      if (++waited > handshake_limit) begin
        fail($sformatf("AXI4-Lite write at 0x%04h: AW or W not taken in %0d cycles", addr,
                       handshake_limit));
        break;
      end
      if (awvalid && awready) begin
        address_done = 1;
        awvalid <= 0;
      end
      if (wvalid && wready) begin
        data_done = 1;
        wvalid <= 0;
      end
    end

    if (address_done && data_done) begin
      last_write_accept = cycle;
      bready <= !random_percent(response_stall_percent);
      waited = 0;
      forever begin
        @(posedge clk);
        if (!rst_n) break;
        if (++waited > handshake_limit) begin
          fail($sformatf("AXI4-Lite write at 0x%04h: no B response in %0d cycles", addr,
                         handshake_limit));
          break;
        end
        if (bvalid && bready) begin
          resp = bresp;
          answered = 1;
          break;
        end
        bready <= !random_percent(response_stall_percent);
      end
    end

    awvalid <= 0;
    wvalid  <= 0;
    bready  <= 0;
    if (debug)
      $display(
          "[%0d] axil write 0x%04h 0x%08h strobes %04b: resp %0d", cycle, addr, data, strb, resp
      );

    write_lock.put(1);
  endtask

  task automatic read_raw(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp, output bit answered);
    bit address_done;
    int waited;
    read_lock.get(1);
    resp = 2'b00;
    data = 0;
    answered = 0;

    araddr  <= addr;
    arprot  <= 3'b000;
    arvalid <= 1;
    address_done = 0;
    waited = 0;

    while (!address_done) begin
      @(posedge clk);
      if (!rst_n) break;
      if (++waited > handshake_limit) begin
        fail($sformatf("AXI4-Lite read at 0x%04h: AR not taken in %0d cycles", addr,
                       handshake_limit));
        break;
      end
      if (arvalid && arready) begin
        address_done = 1;
        arvalid <= 0;
      end
    end

    if (address_done) begin
      last_read_accept = cycle;
      rready <= !random_percent(response_stall_percent);
      waited = 0;
      forever begin
        @(posedge clk);
        if (!rst_n) break;
        if (++waited > handshake_limit) begin
          fail($sformatf("AXI4-Lite read at 0x%04h: no R response in %0d cycles", addr,
                         handshake_limit));
          break;
        end
        if (rvalid && rready) begin
          resp = rresp;
          data = rdata;
          answered = 1;
          break;
        end
        rready <= !random_percent(response_stall_percent);
      end
    end

    arvalid <= 0;
    rready  <= 0;
    if (debug) $display("[%0d] axil read 0x%04h: 0x%08h resp %0d", cycle, addr, data, resp);

    read_lock.put(1);
  endtask

  // Reads addr back to back until stop is set. The next AR is offered while
  // the last response is pending, so ARVALID stays high, and an AR once offered
  // stays until it is taken.
  task automatic read_stream(input logic [15:0] addr, ref bit stop, output int reads);
    int open;
    bit offer;
    int waited;
    read_lock.get(1);
    open  = 0;
    reads = 0;

    araddr  <= addr;
    arprot  <= 3'b000;
    arvalid <= !stop;
    rready  <= !random_percent(response_stall_percent);

    waited = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) break;
      if (rvalid && rready) open--;
      if (arvalid && arready) begin
        open++;
        reads++;
        last_read_accept = cycle;
      end
      if ((rvalid && rready) || (arvalid && arready)) waited = 0;
      else if (++waited > handshake_limit) begin
        fail($sformatf("AXI4-Lite read stream at 0x%04h: no AR or R handshake in %0d cycles", addr,
                       handshake_limit));
        break;
      end
      offer = (arvalid && !arready) || !stop;
      if (!offer && open == 0) break;
      arvalid <= offer;
      rready  <= !random_percent(response_stall_percent);
    end

    arvalid <= 0;
    rready  <= 0;
    if (debug) $display("[%0d] axil read stream 0x%04h: %0d reads", cycle, addr, reads);

    read_lock.put(1);
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       input logic [1:0] expected_resp);
    logic [1:0] resp;
    bit answered;
    write_raw(addr, data, strb, resp, answered);
    check(answered, $sformatf("write at 0x%04h not answered", addr));
    if (answered) check_eq($sformatf("write response at 0x%04h", addr), resp, expected_resp);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    bit answered;
    read_raw(addr, data, resp, answered);
    check(answered, $sformatf("read at 0x%04h not answered", addr));
  endtask

endmodule
