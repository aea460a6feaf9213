// Window, HARQ partition and ring checks on every burst of the AXI4 master
module tf_axi_window_mon (
    input clk,
    input rst_n,

    input        awvalid,
    input        awready,
    input [39:0] awaddr,
    input [ 7:0] awlen,
    input [ 2:0] awuser,
    input        wvalid,
    input        wready,
    input [31:0] wstrb,
    input        arvalid,
    input        arready,
    input [39:0] araddr,
    input [ 7:0] arlen,
    input [ 2:0] aruser
);

  import tf_tb_pkg::*;

  // Copies of what the host programmed and the DUT accepted
  logic   [39:0] window_base      [8];
  logic   [39:0] window_limit     [8];
  logic   [39:0] harq_base        [8];
  logic   [39:0] harq_limit       [8];

  logic   [39:0] desc_ring_base   [8];
  longint        desc_ring_bytes  [8];
  logic   [39:0] ring_base        [8];
  int            ring_entries     [8];
  bit            unread           [8] [4096];

  longint        outside_accesses;
  longint        overwrites;
  longint        bursts_checked;

  typedef struct {
    logic [39:0] addr;
    int queue;
    int beats;
    int beat;
  } write_t;
  write_t writes[$];
  logic [31:0] early_strobes[$];

  function automatic void clear_all();
    for (int q = 0; q < 8; q++) begin
      window_base[q] = 0;
      window_limit[q] = 0;
      harq_base[q] = 0;
      harq_limit[q] = 0;
      set_cpl_ring(q, 0, 0);
      set_desc_ring(q, 0, 0);
    end
  endfunction

  initial clear_all();

  function automatic void set_cpl_ring(int queue, logic [39:0] base, int entries);
    ring_base[queue] = base;
    ring_entries[queue] = entries;
    for (int i = 0; i < 4096; i++) unread[queue][i] = 0;
  endfunction

  function automatic void set_desc_ring(int queue, logic [39:0] base, int entries);
    desc_ring_base[queue]  = base;
    desc_ring_bytes[queue] = 64 * longint'(entries);
  endfunction

  function automatic void consume(int queue, int slot);
    unread[queue][slot] = 0;
  endfunction

  function automatic bit inside_range(logic [39:0] addr, int beats, logic [39:0] base,
                                      logic [39:0] limit);
    longint unsigned first = longint'(addr);
    longint unsigned last = first + 32 * longint'(beats);
    return longint'(base) <= first && last <= longint'(limit);
  endfunction

  function automatic void check_burst(string kind, logic [39:0] addr, int beats, int queue);
    bit allowed;
    allowed = inside_range(addr, beats, window_base[queue], window_limit[queue]) ||
        inside_range(addr, beats, harq_base[queue], harq_limit[queue]);

    bursts_checked++;
    if (!allowed) begin
      outside_accesses++;
      fail($sformatf(
           "%s burst of queue %0d at 0x%010h, %0d beats, outside window [%010h, %010h) and HARQ [%010h, %010h)",
           kind,
           queue,
           addr,
           beats,
           window_base[queue],
           window_limit[queue],
           harq_base[queue],
           harq_limit[queue]
           ));
    end
  endfunction

  function automatic void take_beat(logic [31:0] strobe);
    logic [39:0] addr;
    int queue;
    longint offset;

    queue  = writes[0].queue;
    addr   = writes[0].addr + 40'(32 * writes[0].beat);
    offset = longint'(addr) - longint'(ring_base[queue]);
    if (ring_entries[queue] != 0 && strobe != 0 && offset >= 0 &&
        offset < 32 * longint'(ring_entries[queue])) begin
      int slot = int'(offset / 32);
      if (unread[queue][slot]) begin
        overwrites++;
        fail($sformatf(
             "queue %0d completion slot %0d written again before software read it", queue, slot));
      end
      unread[queue][slot] = 1;
    end

    writes[0].beat++;
    if (writes[0].beat == writes[0].beats) void'(writes.pop_front());
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes.delete();
      early_strobes.delete();
    end else begin
      if (arvalid && arready) check_burst("read", araddr, int'(arlen) + 1, int'(aruser));

      if (awvalid && awready) begin
        write_t write;
        check_burst("write", awaddr, int'(awlen) + 1, int'(awuser));
        for (int q = 0; q < 8; q++) begin
          if (desc_ring_bytes[q] != 0 &&
              longint'(awaddr) < longint'(desc_ring_base[q]) + desc_ring_bytes[q] &&
              longint'(awaddr) + 32 * (longint'(awlen) + 1) > longint'(desc_ring_base[q]))
            fail($sformatf("write at 0x%010h into the descriptor ring of queue %0d", awaddr, q));
        end

        write.addr  = awaddr;
        write.queue = int'(awuser);
        write.beats = int'(awlen) + 1;
        write.beat  = 0;
        writes.push_back(write);
      end

      // completion slots of the issuing queue, W beats ahead of their AW kept aside
      if (wvalid && wready) early_strobes.push_back(wstrb);
      while (early_strobes.size() != 0 && writes.size() != 0) begin
        take_beat(early_strobes.pop_front());
      end
    end
  end

endmodule
