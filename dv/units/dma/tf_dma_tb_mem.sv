// AXI4 slave memory for the tf_dma testbench, with burst rule monitors
module tf_dma_tb_mem
  import tf_dma_tb_pkg::*;
(
    input clk,
    input rst_n,

    input               awvalid,
    output logic        awready,
    input        [ 3:0] awid,
    input        [39:0] awaddr,
    input        [ 7:0] awlen,
    input        [ 2:0] awsize,
    input        [ 1:0] awburst,
    input               awlock,
    input        [ 3:0] awcache,
    input        [ 2:0] awprot,
    input        [ 2:0] awuser,

    input                wvalid,
    output logic         wready,
    input        [255:0] wdata,
    input        [ 31:0] wstrb,
    input                wlast,

    output logic       bvalid,
    input              bready,
    output logic [3:0] bid,
    output logic [1:0] bresp,

    input               arvalid,
    output logic        arready,
    input        [ 3:0] arid,
    input        [39:0] araddr,
    input        [ 7:0] arlen,
    input        [ 2:0] arsize,
    input        [ 1:0] arburst,
    input               arlock,
    input        [ 3:0] arcache,
    input        [ 2:0] arprot,
    input        [ 2:0] aruser,

    output logic         rvalid,
    input                rready,
    output logic [  3:0] rid,
    output logic [255:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,

    // regions of every queue, for the access monitor
    input [8*40-1:0] window_base,
    input [8*40-1:0] window_limit,
    input [8*40-1:0] harq_base,
    input [8*40-1:0] harq_limit
);

  localparam int IDS = 9;
  localparam int READ_LIMIT = 16;
  localparam int WRITE_LIMIT = 8;
  localparam int W_GAP_LIMIT = 4;

  // settings, changed by the testbench between phases
  int fixed_latency = 0;
  int ready_percent = 70;
  int gap_percent = 20;
  int error_period = 0;
  int max_latency = 40;
  int stall_percent = 0;
  int aw_stall_percent = 0;
  bit interleave = 1;

  int errors = 0;
  longint cycle = 0;

  typedef struct {
    int id;
    longint beat;
    int length;
    logic [2:0] user;
    logic [1:0] resp;
    longint due;
  } burst_t;

  // logs read by the scoreboard, one queue per ID in bus order
  beat_t read_log[IDS][$];
  beat_t write_log[IDS][$];

  logic [255:0] memory[longint];
  logic [31:0] random_state = 32'h1234_5678;

  function automatic int draw(input int range);
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return int'(random_state % range);
  endfunction

  function automatic bit chance(input int percent);
    return draw(100) < percent;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("FAIL mem cycle %0d: %s", cycle, message);
  endtask

  function automatic logic [255:0] peek(input longint beat);
    if (memory.exists(beat)) return memory[beat];
    return pattern(beat);
  endfunction

  function automatic bit inside_regions(input logic [2:0] user, input longint first,
                                        input longint length);
    longint start;
    longint stop;
    start = first * 32;
    stop  = (first + length) * 32;
    if (start >= longint'(window_base[40*user+:40]) && stop <= longint'(window_limit[40*user+:40]))
      return 1;
    if (start >= longint'(harq_base[40*user+:40]) && stop <= longint'(harq_limit[40*user+:40]))
      return 1;
    return 0;
  endfunction

  // burst rules shared by AR and AW
  task automatic check_burst(input string channel, input logic [3:0] id, input logic [39:0] addr,
                             input logic [7:0] len, input logic [2:0] size, input logic [1:0] burst,
                             input logic lock, input logic [3:0] cache, input logic [2:0] prot,
                             input logic [2:0] user);
    longint first;
    first = longint'(addr >> 5);
    if (id >= IDS) fail($sformatf("%s ID %0d out of range", channel, id));
    if (len > 15) fail($sformatf("%s burst of %0d beats", channel, len + 1));
    if (size != 3'd5) fail($sformatf("%s size %0d", channel, size));
    if (burst != 2'd1) fail($sformatf("%s burst type %0d", channel, burst));
    if (lock != 1'b0 || cache != 4'b0011 || prot != 3'd0)
      fail($sformatf("%s attributes lock %0d cache %0h prot %0d", channel, lock, cache, prot));
    if (addr[4:0] != 5'd0) fail($sformatf("%s address %h not aligned", channel, addr));
    if ((addr >> 12) != ((addr + 40'(32 * (len + 1)) - 40'd1) >> 12))
      fail($sformatf("%s burst at %h of %0d beats crosses 4 KB", channel, addr, len + 1));
    if (!inside_regions(user, first, longint'(len) + 1))
      fail($sformatf(
           "%s burst at %h of %0d beats outside the regions of queue %0d",
           channel,
           addr,
           len + 1,
           user
           ));
  endtask

  // read side
  burst_t read_pending[IDS][$];
  int read_beat_index[IDS];
  int read_outstanding = 0;
  int read_current = -1;

  function automatic int pick_read();
    int candidates[$];
    int oldest;
    longint oldest_due;
    if (!interleave && read_current >= 0) return read_current;
    oldest = -1;
    oldest_due = 0;
    for (int id = 0; id < IDS; id++) begin
      if (read_pending[id].size() != 0 && read_pending[id][0].due <= cycle) begin
        candidates.push_back(id);
        if (oldest < 0 || read_pending[id][0].due < oldest_due) begin
          oldest = id;
          oldest_due = read_pending[id][0].due;
        end
      end
    end
    if (candidates.size() == 0) return -1;
    if (!interleave) return oldest;
    return candidates[draw(candidates.size())];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid <= 1'b0;
      rid <= 4'd0;
      rdata <= '0;
      rresp <= 2'b00;
      rlast <= 1'b0;
      read_outstanding = 0;
      read_current = -1;
      for (int id = 0; id < IDS; id++) begin
        read_pending[id].delete();
        read_log[id].delete();
        read_beat_index[id] = 0;
      end
    end else begin
      if (rvalid && rready && rlast) read_outstanding--;

      // AR
      if (arvalid && arready) begin
        burst_t burst;
        check_burst("AR", arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, aruser);
        burst.id = int'(arid);
        burst.beat = longint'(araddr >> 5);
        burst.length = int'(arlen) + 1;
        burst.user = aruser;
        burst.resp = 2'b00;
        burst.due = cycle + ((fixed_latency != 0) ? fixed_latency :
                             1 + draw(max_latency) + (chance(10) ? draw(120) : 0));
        read_pending[burst.id].push_back(burst);
        read_outstanding++;
        if (read_outstanding > READ_LIMIT)
          fail($sformatf("%0d read bursts outstanding", read_outstanding));
      end
      arready <= (fixed_latency != 0) ? 1'b1 : chance(ready_percent);

      // R, interleaved beat by beat between IDs unless told otherwise
      if (rvalid && !rready) fail("RREADY low after reset");
      if (!rvalid || rready) begin
        int id;
        rvalid <= 1'b0;
        id = -1;
        if (fixed_latency != 0 || !chance(gap_percent)) id = pick_read();
        if (id >= 0) begin
          burst_t burst;
          beat_t entry;
          int index;
          burst = read_pending[id][0];
          index = read_beat_index[id];
          entry.beat = burst.beat + longint'(index);
          entry.data = peek(entry.beat);
          entry.resp = beat_error(entry.beat, 0, error_period);
          entry.user = burst.user;
          entry.strb = '1;
          read_log[id].push_back(entry);
          rvalid <= 1'b1;
          rid <= 4'(id);
          rdata <= entry.data;
          rresp <= entry.resp;
          rlast <= (index == burst.length - 1);
          if (index == burst.length - 1) begin
            void'(read_pending[id].pop_front());
            read_beat_index[id] = 0;
            read_current = -1;
          end else begin
            read_beat_index[id] = index + 1;
            read_current = id;
          end
        end
      end
    end
  end

  // write side
  burst_t write_addressed[$];
  burst_t write_answer[IDS][$];
  int write_outstanding = 0;
  int write_beat_index = 0;
  logic [1:0] write_burst_resp = 2'b00;
  longint write_owed = 0;
  int write_gap = 0;
  int aw_stall = 0;
  int w_stall = 0;
  int aw_held_cycles = 0;

  // ready with now and then a long stall, so AW and W drift apart
  function automatic bit next_ready(inout int stall, input int percent);
    if (fixed_latency != 0) return 1'b1;
    if (stall > 0) begin
      stall--;
      return 1'b0;
    end
    if (chance(percent)) begin
      stall = 8 + draw(16);
      return 1'b0;
    end
    return chance(ready_percent);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= 4'd0;
      bresp <= 2'b00;
      write_outstanding = 0;
      write_beat_index = 0;
      write_burst_resp = 2'b00;
      write_owed = 0;
      write_gap = 0;
      aw_stall = 0;
      w_stall = 0;
      write_addressed.delete();
      for (int id = 0; id < IDS; id++) begin
        write_answer[id].delete();
        write_log[id].delete();
      end
    end else begin
      if (bvalid && bready) write_outstanding--;

      // once an AW is taken, its W beats must flow
      if (write_owed > 0 && !wvalid) begin
        write_gap++;
        if (write_gap > W_GAP_LIMIT)
          fail($sformatf("W idle for %0d cycles with %0d beats owed", write_gap, write_owed));
      end else begin
        write_gap = 0;
      end
      // AW
      if (awvalid && awready) begin
        burst_t burst;
        check_burst("AW", awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awuser);
        burst.id = int'(awid);
        burst.beat = longint'(awaddr >> 5);
        burst.length = int'(awlen) + 1;
        burst.user = awuser;
        burst.resp = 2'b00;
        burst.due = 0;
        write_addressed.push_back(burst);
        write_owed += burst.length;
        write_outstanding++;
        if (write_outstanding > WRITE_LIMIT)
          fail($sformatf("%0d write bursts outstanding", write_outstanding));
      end
      if (awvalid && !awready) aw_held_cycles++;
      awready <= next_ready(aw_stall, stall_percent + aw_stall_percent);
      if (wvalid && write_owed == 0) fail("W beat ahead of its AW");

      // W
      if (wvalid && wready) begin
        if (write_addressed.size() == 0) begin
          fail("W beat without an address");
        end else begin
          burst_t burst;
          beat_t entry;
          logic [255:0] value;
          burst = write_addressed[0];
          entry.beat = burst.beat + longint'(write_beat_index);
          entry.data = wdata;
          entry.strb = wstrb;
          entry.user = burst.user;
          entry.resp = beat_error(entry.beat, 1, error_period);
          write_log[burst.id].push_back(entry);
          value = peek(entry.beat);
          for (int byte_index = 0; byte_index < 32; byte_index++)
          if (wstrb[byte_index]) value[8*byte_index+:8] = wdata[8*byte_index+:8];
          memory[entry.beat] = value;
          write_owed--;
          if (entry.resp != 2'b00 && write_burst_resp == 2'b00) write_burst_resp = entry.resp;
          if (wlast != (write_beat_index == burst.length - 1))
            fail($sformatf("WLAST %0d on beat %0d of %0d", wlast, write_beat_index, burst.length));
          if (write_beat_index == burst.length - 1) begin
            void'(write_addressed.pop_front());
            burst.due  = cycle + ((fixed_latency != 0) ? fixed_latency : 1 + draw(max_latency));
            burst.resp = write_burst_resp;
            write_answer[burst.id].push_back(burst);
            write_beat_index = 0;
            write_burst_resp = 2'b00;
          end else begin
            write_beat_index++;
          end
        end
      end
      wready <= next_ready(w_stall, stall_percent);

      // B, any ID whose oldest burst is due
      if (!bvalid || bready) begin
        int candidates[$];
        candidates.delete();
        bvalid <= 1'b0;
        for (int id = 0; id < IDS; id++)
        if (write_answer[id].size() != 0 && write_answer[id][0].due <= cycle)
          candidates.push_back(id);
        if (candidates.size() != 0 && (fixed_latency != 0 || !chance(gap_percent))) begin
          int id;
          burst_t burst;
          id = candidates[draw(candidates.size())];
          burst = write_answer[id].pop_front();
          bvalid <= 1'b1;
          bid <= 4'(id);
          bresp <= burst.resp;
        end
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

endmodule
