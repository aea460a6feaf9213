// AXI4 memory slave for the 256-bit master, with latency, backpressure and error injection
module tf_axi_mem (
    input clk,
    input rst_n,

    input               awvalid,
    output logic        awready,
    input        [ 3:0] awid,
    input        [39:0] awaddr,
    input        [ 7:0] awlen,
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
    input        [ 2:0] aruser,

    output logic         rvalid,
    input                rready,
    output logic [  3:0] rid,
    output logic [255:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast
);

  import tf_tb_pkg::*;

  // Sparse memory of 32-byte beats, indexed by address bits 39:5
  logic [255:0] beats[longint unsigned];

  // Settings, changed by the tests
  int latency_min = 1;
  int latency_max = 20;
  int fixed_latency = 0;
  int write_latency = 0;
  int aw_stall_percent = 0;
  int w_stall_percent = 0;
  int b_stall_percent = 0;
  int ar_stall_percent = 0;
  int r_stall_percent = 0;
  bit interleave = 1;

  // AW held back for up to 16 cycles while W beats are taken, so data can beat its address
  int w_first_percent = 0;
  int aw_hold;
  longint early_w_beats;

  // Read data is normally taken when each R beat is sent, so a host write that
  // races an outstanding read is seen. +mem_read_at_accept takes the burst's
  // data when AR is accepted instead, for telling such races from other faults.
  bit read_at_accept = $test$plusargs("mem_read_at_accept");

  typedef struct {
    longint unsigned low;
    longint unsigned high;
    logic [1:0] resp;
  } error_range_t;
  error_range_t error_ranges[$];

  typedef struct {
    logic [39:0] addr;
    int beats;
    int id;
    int user;
    longint due;
    int beat;
    logic [1:0] resp;
    logic [255:0] data[16];
  } burst_t;

  burst_t reads[$];
  burst_t writes[$];
  burst_t responses[$];
  logic [255:0] early_data[$];
  logic [31:0] early_strb[$];
  logic early_last[$];

  bit debug = $test$plusargs("mem_debug");
  int read_current;
  int response_current;
  longint cycle;
  longint read_bursts;
  longint write_bursts;

  // Backdoor access
  function automatic logic [255:0] fill_pattern(longint unsigned index);
    logic [31:0] word;
    word = 32'hDEAD_0000 ^ 32'(index * 32'h9E37_79B9);
    return {8{word}};
  endfunction

  function automatic logic [255:0] peek_beat(logic [39:0] addr);
    longint unsigned index = longint'(addr >> 5);
    if (beats.exists(index)) return beats[index];
    return fill_pattern(index);
  endfunction

  function automatic void poke_beat(logic [39:0] addr, logic [255:0] data);
    beats[longint'(addr>>5)] = data;
  endfunction

  function automatic logic [7:0] peek_byte(logic [39:0] addr);
    logic [255:0] beat = peek_beat(addr);
    return beat[8*addr[4:0]+:8];
  endfunction

  function automatic void poke_byte(logic [39:0] addr, logic [7:0] value);
    logic [255:0] beat = peek_beat(addr);
    beat[8*addr[4:0]+:8] = value;
    poke_beat(addr, beat);
  endfunction

  function automatic logic [31:0] peek_word(logic [39:0] addr);
    logic [255:0] beat = peek_beat(addr);
    return beat[32*addr[4:2]+:32];
  endfunction

  function automatic void poke_word(logic [39:0] addr, logic [31:0] value);
    logic [255:0] beat = peek_beat(addr);
    beat[32*addr[4:2]+:32] = value;
    poke_beat(addr, beat);
  endfunction

  // Beats written by a burst whose B response has not been given yet
  bit unanswered[longint unsigned];

  function automatic bit write_unanswered(logic [39:0] addr);
    return unanswered.exists(longint'(addr >> 5));
  endfunction

  function automatic void fill_zero(logic [39:0] addr, longint unsigned bytes);
    for (longint unsigned offset = 0; offset < bytes; offset += 32)
    poke_beat(addr + 40'(offset), '0);
  endfunction

  // Error injection
  function automatic void add_error(logic [39:0] low, logic [39:0] high, logic [1:0] resp);
    error_range_t range;
    range.low  = longint'(low);
    range.high = longint'(high);
    range.resp = resp;
    error_ranges.push_back(range);
  endfunction

  function automatic void clear_errors();
    error_ranges.delete();
  endfunction

  function automatic logic [1:0] beat_resp(logic [39:0] addr);
    foreach (error_ranges[i])
    if (longint'(addr) + 32 > error_ranges[i].low && longint'(addr) < error_ranges[i].high)
      return error_ranges[i].resp;
    return TF_AXI_RESP_OKAY;
  endfunction

  function automatic int draw_latency();
    if (fixed_latency > 0) return fixed_latency;
    return int'(random_range(latency_min, latency_max));
  endfunction

  // Picks the next read burst to send a beat of: the oldest of a randomly
  // chosen ID among those whose oldest burst is due.
  function automatic int pick_read();
    int candidates[$];
    bit seen[16];
    foreach (reads[i]) begin
      if (!seen[reads[i].id]) begin
        seen[reads[i].id] = 1;
        if (reads[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  function automatic int pick_response();
    int candidates[$];
    bit seen[16];
    foreach (responses[i]) begin
      if (!seen[responses[i].id]) begin
        seen[responses[i].id] = 1;
        if (responses[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  task automatic present_read(int index);
    burst_t burst;
    logic [39:0] addr;
    burst = reads[index];
    addr  = burst.addr + 40'(32 * burst.beat);
    rvalid <= 1;
    rid <= 4'(burst.id);
    rdata <= read_at_accept ? burst.data[burst.beat] : peek_beat(addr);
    rresp <= beat_resp(addr);
    rlast <= (burst.beat == burst.beats - 1);
    read_current = index;
  endtask

  // Write beats land in the oldest write burst still missing data
  task automatic take_write_beat(logic [255:0] data, logic [31:0] strb, logic last);
    int index;
    logic [39:0] addr;
    logic [255:0] beat;

    index = -1;
    foreach (writes[i]) begin
      if (writes[i].beat < writes[i].beats) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      early_w_beats++;
      early_data.push_back(data);
      early_strb.push_back(strb);
      early_last.push_back(last);
      return;
    end

    addr = writes[index].addr + 40'(32 * writes[index].beat);
    if (last != (writes[index].beat == writes[index].beats - 1))
      fail($sformatf(
           "memory: WLAST %0d on beat %0d of %0d at 0x%010h",
           last,
           writes[index].beat,
           writes[index].beats,
           writes[index].addr
           ));

    if (beat_resp(addr) != TF_AXI_RESP_OKAY) begin
      writes[index].resp = beat_resp(addr);
    end else begin
      beat = peek_beat(addr);
      for (int b = 0; b < 32; b++) if (strb[b]) beat[8*b+:8] = data[8*b+:8];
      poke_beat(addr, beat);
      unanswered[longint'(addr>>5)] = 1;
    end

    writes[index].beat++;
    if (writes[index].beat == writes[index].beats) begin
      burst_t done;
      done = writes[index];
      done.due = cycle + (write_latency > 0 ? write_latency : draw_latency());
      responses.push_back(done);
      writes.delete(index);
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 0;
      wready <= 0;
      bvalid <= 0;
      arready <= 0;
      rvalid <= 0;
      rlast <= 0;
      rid <= 0;
      rresp <= 0;
      bid <= 0;
      bresp <= 0;
      reads.delete();
      writes.delete();
      unanswered.delete();
      responses.delete();
      early_data.delete();
      early_strb.delete();
      early_last.delete();
      read_current = -1;
      response_current = -1;
      aw_hold = 0;
    end else begin
      cycle = cycle + 1;

      // read address
      if (arvalid && arready) begin
        burst_t burst;
        burst.addr = araddr;
        burst.beats = int'(arlen) + 1;
        burst.id = int'(arid);
        burst.user = int'(aruser);
        burst.due = cycle + draw_latency();
        burst.beat = 0;
        burst.resp = TF_AXI_RESP_OKAY;
        for (int b = 0; b < burst.beats && b < 16; b++)
        burst.data[b] = peek_beat(araddr + 40'(32 * b));
        reads.push_back(burst);
        read_bursts++;
        if (debug)
          $display(
              "[%0d] mem AR id %0d user %0d addr 0x%010h beats %0d",
              cycle,
              burst.id,
              burst.user,
              burst.addr,
              burst.beats
          );
      end

      arready <= !random_percent(ar_stall_percent);

      // read data, one beat per cycle from any due ID when interleaving
      if (rvalid && rready) begin
        if (debug) $display("[%0d] mem R id %0d last %0d resp %0d", cycle, rid, rlast, rresp);
        reads[read_current].beat++;
        if (reads[read_current].beat == reads[read_current].beats) begin
          reads.delete(read_current);
          read_current = -1;
        end
        rvalid <= 0;
      end

      if ((!rvalid || rready) && !random_percent(r_stall_percent)) begin
        int index;
        if (!interleave && read_current >= 0) index = read_current;
        else index = pick_read();
        if (index >= 0) present_read(index);
      end

      // write address and data
      if (awvalid && awready) begin
        burst_t burst;
        burst.addr = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.id = int'(awid);
        burst.user = int'(awuser);
        burst.due = 0;
        burst.beat = 0;
        burst.resp = TF_AXI_RESP_OKAY;
        writes.push_back(burst);
        write_bursts++;
        if (debug)
          $display(
              "[%0d] mem AW id %0d user %0d addr 0x%010h beats %0d",
              cycle,
              burst.id,
              burst.user,
              burst.addr,
              burst.beats
          );
        while (early_data.size() != 0 && writes.size() != 0) begin
          take_write_beat(early_data.pop_front(), early_strb.pop_front(), early_last.pop_front());
        end
      end

      if (aw_hold > 0) begin
        aw_hold--;
        awready <= 0;
      end else if (awvalid && !awready && random_percent(w_first_percent)) begin
        aw_hold = int'(random_range(1, 16));
        awready <= 0;
      end else begin
        awready <= !random_percent(aw_stall_percent);
      end

      if (wvalid && wready) take_write_beat(wdata, wstrb, wlast);
      wready <= !random_percent(w_stall_percent);

      // write response
      if (bvalid && bready) begin
        if (debug) $display("[%0d] mem B id %0d resp %0d", cycle, bid, bresp);
        for (int b = 0; b < responses[response_current].beats; b++)
        unanswered.delete(longint'((responses[response_current].addr >> 5) + b));
        responses.delete(response_current);
        response_current = -1;
        bvalid <= 0;
      end

      if ((!bvalid || bready) && !random_percent(b_stall_percent)) begin
        int index;
        index = pick_response();
        if (index >= 0) begin
          bvalid <= 1;
          bid <= 4'(responses[index].id);
          bresp <= responses[index].resp;
          response_current = index;
        end
      end
    end
  end

  final
    if (write_bursts != 0)
      $display("memory: %0d read and %0d write bursts, %0d write beats taken before their AW",
               read_bursts, write_bursts, early_w_beats);

endmodule
