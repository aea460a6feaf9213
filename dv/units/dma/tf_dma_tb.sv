// Nine tf_dma clients against an AXI4 memory model. A scoreboard predicts the
// region outcome, data and status of every request.
module tf_dma_tb;
  import tf_dma_tb_pkg::*;

  localparam int CLIENTS = 9;
  localparam int QUEUES = 8;
  localparam longint ADDRESS_TOP = 64'd1 << 40;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  // power-on reset, asserted before the first edge
  initial rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  logic                   m_axi_awvalid;
  logic                   m_axi_awready;
  logic [            3:0] m_axi_awid;
  logic [           39:0] m_axi_awaddr;
  logic [            7:0] m_axi_awlen;
  logic [            2:0] m_axi_awsize;
  logic [            1:0] m_axi_awburst;
  logic                   m_axi_awlock;
  logic [            3:0] m_axi_awcache;
  logic [            2:0] m_axi_awprot;
  logic [            2:0] m_axi_awuser;
  logic                   m_axi_wvalid;
  logic                   m_axi_wready;
  logic [          255:0] m_axi_wdata;
  logic [           31:0] m_axi_wstrb;
  logic                   m_axi_wlast;
  logic                   m_axi_bvalid;
  logic                   m_axi_bready;
  logic [            3:0] m_axi_bid;
  logic [            1:0] m_axi_bresp;
  logic                   m_axi_arvalid;
  logic                   m_axi_arready;
  logic [            3:0] m_axi_arid;
  logic [           39:0] m_axi_araddr;
  logic [            7:0] m_axi_arlen;
  logic [            2:0] m_axi_arsize;
  logic [            1:0] m_axi_arburst;
  logic                   m_axi_arlock;
  logic [            3:0] m_axi_arcache;
  logic [            2:0] m_axi_arprot;
  logic [            2:0] m_axi_aruser;
  logic                   m_axi_rvalid;
  logic                   m_axi_rready;
  logic [            3:0] m_axi_rid;
  logic [          255:0] m_axi_rdata;
  logic [            1:0] m_axi_rresp;
  logic                   m_axi_rlast;

  logic [    CLIENTS-1:0] rd_req_valid = '0;
  logic [    CLIENTS-1:0] rd_req_ready;
  logic [  CLIENTS*3-1:0] rd_req_queue = '0;
  logic [    CLIENTS-1:0] rd_req_region = '0;
  logic [ CLIENTS*40-1:0] rd_req_addr = '0;
  logic [ CLIENTS*12-1:0] rd_req_beats = '0;
  logic [    CLIENTS-1:0] rd_valid;
  logic [    CLIENTS-1:0] rd_ready = '0;
  logic [CLIENTS*256-1:0] rd_data;
  logic [    CLIENTS-1:0] rd_last;
  logic [  CLIENTS*2-1:0] rd_status;
  logic [    CLIENTS-1:0] wr_req_valid = '0;
  logic [    CLIENTS-1:0] wr_req_ready;
  logic [  CLIENTS*3-1:0] wr_req_queue = '0;
  logic [    CLIENTS-1:0] wr_req_region = '0;
  logic [ CLIENTS*40-1:0] wr_req_addr = '0;
  logic [ CLIENTS*12-1:0] wr_req_beats = '0;
  logic [    CLIENTS-1:0] wr_valid = '0;
  logic [    CLIENTS-1:0] wr_ready;
  logic [CLIENTS*256-1:0] wr_data = '0;
  logic [ CLIENTS*32-1:0] wr_strb = '0;
  logic [    CLIENTS-1:0] wr_last = '0;
  logic [    CLIENTS-1:0] wr_resp_valid;
  logic [    CLIENTS-1:0] wr_resp_ready = '0;
  logic [  CLIENTS*2-1:0] wr_resp_status;
  logic [  QUEUES*40-1:0] window_base = '0;
  logic [  QUEUES*40-1:0] window_limit = '0;
  logic [  QUEUES*40-1:0] harq_base = '0;
  logic [  QUEUES*40-1:0] harq_limit = '0;
  logic [     QUEUES-1:0] dma_queue_busy;

  tf_dma u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awlock   (m_axi_awlock),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awuser   (m_axi_awuser),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arlock   (m_axi_arlock),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_aruser   (m_axi_aruser),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .rd_req_valid   (rd_req_valid),
      .rd_req_ready   (rd_req_ready),
      .rd_req_queue   (rd_req_queue),
      .rd_req_region  (rd_req_region),
      .rd_req_addr    (rd_req_addr),
      .rd_req_beats   (rd_req_beats),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd_data        (rd_data),
      .rd_last        (rd_last),
      .rd_status      (rd_status),
      .wr_req_valid   (wr_req_valid),
      .wr_req_ready   (wr_req_ready),
      .wr_req_queue   (wr_req_queue),
      .wr_req_region  (wr_req_region),
      .wr_req_addr    (wr_req_addr),
      .wr_req_beats   (wr_req_beats),
      .wr_valid       (wr_valid),
      .wr_ready       (wr_ready),
      .wr_data        (wr_data),
      .wr_strb        (wr_strb),
      .wr_last        (wr_last),
      .wr_resp_valid  (wr_resp_valid),
      .wr_resp_ready  (wr_resp_ready),
      .wr_resp_status (wr_resp_status),
      .qm_window_base (window_base),
      .qm_window_limit(window_limit),
      .qm_harq_base   (harq_base),
      .qm_harq_limit  (harq_limit),
      .dma_queue_busy (dma_queue_busy)
  );

  tf_dma_tb_mem u_mem (
      .clk         (clk),
      .rst_n       (rst_n),
      .awvalid     (m_axi_awvalid),
      .awready     (m_axi_awready),
      .awid        (m_axi_awid),
      .awaddr      (m_axi_awaddr),
      .awlen       (m_axi_awlen),
      .awsize      (m_axi_awsize),
      .awburst     (m_axi_awburst),
      .awlock      (m_axi_awlock),
      .awcache     (m_axi_awcache),
      .awprot      (m_axi_awprot),
      .awuser      (m_axi_awuser),
      .wvalid      (m_axi_wvalid),
      .wready      (m_axi_wready),
      .wdata       (m_axi_wdata),
      .wstrb       (m_axi_wstrb),
      .wlast       (m_axi_wlast),
      .bvalid      (m_axi_bvalid),
      .bready      (m_axi_bready),
      .bid         (m_axi_bid),
      .bresp       (m_axi_bresp),
      .arvalid     (m_axi_arvalid),
      .arready     (m_axi_arready),
      .arid        (m_axi_arid),
      .araddr      (m_axi_araddr),
      .arlen       (m_axi_arlen),
      .arsize      (m_axi_arsize),
      .arburst     (m_axi_arburst),
      .arlock      (m_axi_arlock),
      .arcache     (m_axi_arcache),
      .arprot      (m_axi_arprot),
      .aruser      (m_axi_aruser),
      .rvalid      (m_axi_rvalid),
      .rready      (m_axi_rready),
      .rid         (m_axi_rid),
      .rdata       (m_axi_rdata),
      .rresp       (m_axi_rresp),
      .rlast       (m_axi_rlast),
      .window_base (window_base),
      .window_limit(window_limit),
      .harq_base   (harq_base),
      .harq_limit  (harq_limit)
  );

  // requests and their predicted outcome
  typedef struct {
    int serial;
    logic [2:0] queue;
    bit region;
    longint addr;
    int beats;
    bit ok;
    int pause_after;
    int pause_cycles;
  } request_t;

  typedef struct {
    int serial;
    longint beat;
    logic [255:0] data;
    logic [31:0] strb;
    logic [2:0] queue;
  } expect_t;

  request_t read_plan[CLIENTS][$];
  request_t write_plan[CLIENTS][$];
  request_t read_open[CLIENTS][$];
  request_t write_open[CLIENTS][$];
  request_t write_feed[CLIENTS][$];
  expect_t write_expect[CLIENTS][$];

  int read_beat[CLIENTS];
  int feed_beat[CLIENTS];
  int feed_pause[CLIENTS];
  longint stored_beats[CLIENTS];
  longint addressed_beats[CLIENTS];
  int open_count[QUEUES];
  int fed_serial[CLIENTS];

  // settings
  string mode;
  int seed;
  int requests;
  int rd_ready_percent;
  int wr_valid_percent;
  int resp_ready_percent;
  int request_percent;
  longint watchdog_cycles;

  int errors = 0;
  longint cycle = 0;
  int read_answers = 0;
  int read_refusals = 0;
  int read_bus = 0;
  int write_answers = 0;
  int write_refusals = 0;
  int write_bus = 0;
  int read_beats_checked = 0;
  int write_beats_checked = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("FAIL cycle %0d: %s", cycle, message);
  endtask

  // random numbers, one xorshift stream per client and one for the set-up
  logic [31:0] random_state[CLIENTS+1];

  function automatic int draw(input int stream, input int range);
    logic [31:0] value;
    value = random_state[stream];
    value = value ^ (value << 13);
    value = value ^ (value >> 17);
    value = value ^ (value << 5);
    random_state[stream] = value;
    return int'(value % range);
  endfunction

  function automatic bit chance(input int stream, input int percent);
    return draw(stream, 100) < percent;
  endfunction

  function automatic logic [255:0] write_data_of(input int client, input int serial,
                                                 input int beat);
    logic [255:0] value;
    for (int word = 0; word < 8; word++)
    value[32*word+:32] =
        mix(longint'(client) * 1000003 + longint'(serial) * 4099 + beat, 200 + word);
    return value;
  endfunction

  function automatic logic [31:0] write_strb_of(input int client, input int serial, input int beat);
    logic [31:0] hash;
    hash = mix(longint'(client) * 7919 + longint'(serial) * 131 + beat, 300);
    if (hash[1:0] != 2'b00) return 32'hffff_ffff;
    return mix(longint'(client) * 7919 + longint'(serial) * 131 + beat, 301);
  endfunction

  // region outcome, worked out from the request alone
  function automatic longint region_base(input logic [2:0] queue, input bit region);
    return region ? longint'(harq_base[40*queue+:40]) : longint'(window_base[40*queue+:40]);
  endfunction

  function automatic longint region_limit(input logic [2:0] queue, input bit region);
    return region ? longint'(harq_limit[40*queue+:40]) : longint'(window_limit[40*queue+:40]);
  endfunction

  function automatic bit predict_ok(input request_t request);
    longint base;
    longint limit;
    base  = region_base(request.queue, request.region);
    limit = region_limit(request.queue, request.region);
    return request.beats > 0 && request.addr >= base && request.addr + 32 * longint'(request.beats) <= limit;
  endfunction

  // regions of the random modes
  task automatic set_regions();
    for (int queue = 0; queue < QUEUES; queue++) begin
      longint base;
      longint size;
      base = (longint'(queue + 1) << 32) + 32 * longint'(draw(CLIENTS, 2048));
      size = 32 * longint'(256 + draw(CLIENTS, 4096));
      window_base[40*queue+:40] = 40'(base);
      window_limit[40*queue+:40] = 40'(base + size);
      base = (longint'(queue + 1) << 32) + 64'h8000_0000 + 32 * longint'(draw(CLIENTS, 2048));
      size = 32 * longint'(256 + draw(CLIENTS, 2048));
      harq_base[40*queue+:40] = 40'(base);
      harq_limit[40*queue+:40] = 40'(base + size);
    end
    // a window ending at the top of the address space and an empty partition
    window_base[40*6+:40]  = 40'(ADDRESS_TOP - 64'h2_0000);
    window_limit[40*6+:40] = 40'(ADDRESS_TOP - 32);
    harq_base[40*7+:40]    = 40'd0;
    harq_limit[40*7+:40]   = 40'd0;
  endtask

  function automatic int random_beats(input int stream);
    int kind;
    kind = draw(stream, 10);
    if (kind < 3) return 1 + draw(stream, 4);
    if (kind < 7) return 5 + draw(stream, 36);
    return 41 + draw(stream, 260);
  endfunction

  // Addresses cluster at the region edges and at 4 KB boundaries, so about
  // half of the requests are refused.
  function automatic request_t random_request(input int stream, input int serial);
    request_t request;
    longint base;
    longint limit;
    longint span;
    longint boundary;
    int kind;
    request.serial = serial;
    request.queue = 3'(draw(stream, QUEUES));
    request.region = draw(stream, 4) == 0;
    request.beats = random_beats(stream);
    request.pause_after = -1;
    request.pause_cycles = 0;

    base = region_base(request.queue, request.region);
    limit = region_limit(request.queue, request.region);
    span = (limit > base) ? (limit - base) / 32 : 1;

    kind = draw(stream, 100);
    if (kind < 30) begin
      request.addr = base + 32 * longint'(draw(stream, int'(span)));
      if (request.addr + 32 * request.beats > limit && limit - 32 * request.beats >= base)
        request.addr = limit - 32 * request.beats;
    end else if (kind < 42) begin
      request.addr = base;
    end else if (kind < 54) begin
      request.addr = limit - 32 * longint'(request.beats);
    end else if (kind < 64) begin
      request.addr = limit - 32 * longint'(request.beats - 1);
    end else if (kind < 72) begin
      request.addr = base - 32;
    end else if (kind < 93) begin
      boundary = ((base + 32 * longint'(draw(stream, int'(span)))) & ~64'hfff) + 4096;
      request.addr = boundary - 32 * longint'(1 + draw(stream, 24));
    end else if (kind < 97) begin
      // inside the top window but running past the end of the address space
      request.queue  = 3'd6;
      request.region = 1'b0;
      if (request.beats < 2) request.beats = 2;
      request.addr = ADDRESS_TOP - 32 * longint'(1 + draw(stream, request.beats - 1));
    end else begin
      request.addr = 32 * longint'(draw(stream, 1 << 30));
    end

    if (request.addr < 0) request.addr = 0;
    if (request.addr >= ADDRESS_TOP) request.addr = ADDRESS_TOP - 32;
    request.ok = predict_ok(request);
    return request;
  endfunction

  function automatic request_t plain_request(input int serial, input logic [2:0] queue,
                                             input longint addr, input int beats);
    request_t request;
    request.serial = serial;
    request.queue = queue;
    request.region = 1'b0;
    request.addr = addr;
    request.beats = beats;
    request.pause_after = -1;
    request.pause_cycles = 0;
    request.ok = predict_ok(request);
    return request;
  endfunction

  // plans
  longint perf_start_cycle;
  longint perf_first[CLIENTS];
  longint perf_last[CLIENTS];
  int perf_beats[CLIENTS];
  longint r_channel_beats = 0;
  longint r_channel_window_start = -1;
  longint r_channel_window_end = -1;
  int perf_phase = 0;
  longint stall_resume_cycle = -1;
  longint stall_others_done_cycle = -1;

  task automatic plan_random();
    for (int client = 0; client < CLIENTS; client++) begin
      for (int index = 0; index < requests; index++) begin
        read_plan[client].push_back(random_request(client, index));
        write_plan[client].push_back(random_request(client, index));
      end
    end
  endtask

  task automatic plan_stall();
    // client 3 stops after 20 of 40 beats, the others keep writing
    request_t request;
    window_base[40*2+:40] = 40'h20_0000_0000;
    window_limit[40*2+:40] = 40'h20_0010_0000;
    window_base[40*4+:40] = 40'h40_0000_0000;
    window_limit[40*4+:40] = 40'h40_0010_0000;

    request = plain_request(0, 3'd2, 64'h20_0000_1000, 40);
    request.pause_after = 20;
    request.pause_cycles = 3000;

    write_plan[3].push_back(request);
    for (int client = 0; client < CLIENTS; client++) begin
      if (client == 3 || client == 1 || client == 7) continue;
      for (int index = 0; index < 12; index++) begin
        write_plan[client].push_back(plain_request(
                                     index,
                                     3'd4,
                                     64'h40_0000_0000 + longint'(client) * 64'h1_0000 +
                          longint'(index) * 64'h1000 + 32 * longint'(draw(
                                         client, 64
                                     )),
                                     1 + draw(
                                         client, 60)
                                     ));
      end
    end
  endtask

  task automatic plan_perf();
    window_base[40*1+:40]  = 40'h10_0000_0000;
    window_limit[40*1+:40] = 40'h10_0100_0000;
    read_plan[1].push_back(plain_request(0, 3'd1, 64'h10_0000_0000, 4000));
    // phase two, five 32-beat buffers sharing the R channel
    for (int client = 0; client <= 5; client++) begin
      if (client == 1) continue;
      read_plan[client].push_back(
          plain_request(0, 3'd1, 64'h10_0010_0000 + longint'(client) * 64'h10_0000, 1500));
    end
    // phase three, all nine clients asking for more than 16 bursts
    for (int client = 0; client < CLIENTS; client++)
      read_plan[client].push_back(plain_request(
                                  1, 3'd1, 64'h10_0090_0000 + longint'(client) * 64'h1_0000, 1000));
  endtask

  // bus trace for debugging, enabled with +trace
  bit trace;
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (m_axi_arvalid && m_axi_arready)
        $display(
            "%0d AR id %0d addr %h len %0d user %0d",
            cycle,
            m_axi_arid,
            m_axi_araddr,
            m_axi_arlen,
            m_axi_aruser
        );
      if (m_axi_awvalid && m_axi_awready)
        $display(
            "%0d AW id %0d addr %h len %0d user %0d",
            cycle,
            m_axi_awid,
            m_axi_awaddr,
            m_axi_awlen,
            m_axi_awuser
        );
      if (m_axi_wvalid && m_axi_wready) $display("%0d W last %0d", cycle, m_axi_wlast);
      if (m_axi_bvalid && m_axi_bready)
        $display("%0d B id %0d resp %0d", cycle, m_axi_bid, m_axi_bresp);
      if (m_axi_rvalid && m_axi_rready)
        $display("%0d R id %0d resp %0d last %0d", cycle, m_axi_rid, m_axi_rresp, m_axi_rlast);
    end
  end

  // edge cases reached, counted over accepted handshakes of both directions
  int edge_base_ok = 0;
  int edge_limit_ok = 0;
  int edge_one_over = 0;
  int edge_one_under = 0;
  int edge_page_cross_ok = 0;
  int edge_address_top = 0;

  task automatic count_edges(input request_t request);
    longint base;
    longint limit;
    longint stop;
    base  = region_base(request.queue, request.region);
    limit = region_limit(request.queue, request.region);
    stop  = request.addr + 32 * longint'(request.beats);
    if (request.ok && request.addr == base) edge_base_ok++;
    if (request.ok && stop == limit) edge_limit_ok++;
    if (!request.ok && stop == limit + 32 && request.addr >= base) edge_one_over++;
    if (!request.ok && request.addr == base - 32) edge_one_under++;
    if (request.ok && (request.addr >> 12) != ((stop - 1) >> 12)) edge_page_cross_ok++;
    if (stop > ADDRESS_TOP) edge_address_top++;
  endtask

  // per-cycle driver and scoreboard
  always @(posedge clk) begin
    bit read_accept [CLIENTS];
    bit write_accept[CLIENTS];
    cycle <= cycle + 1;

    // nothing is taken in reset
    if (!rst_n && (|rd_req_ready || |wr_req_ready || |wr_ready || m_axi_rready || m_axi_bready))
      fail("a ready is high in reset");

    // queue busy against the count of open requests
    for (int queue = 0; queue < QUEUES; queue++)
    if (dma_queue_busy[queue] != (open_count[queue] != 0))
      fail($sformatf(
           "dma_queue_busy[%0d] is %0d with %0d open requests",
           queue,
           dma_queue_busy[queue],
           open_count[queue]
           ));

    // AW only for beats already taken from the client
    if (m_axi_awvalid && m_axi_awready) begin
      int id;
      id = int'(m_axi_awid);
      addressed_beats[id] += longint'(m_axi_awlen) + 1;
      if (addressed_beats[id] > stored_beats[id])
        fail($sformatf(
             "AW of client %0d covers %0d beats, only %0d buffered",
             id,
             addressed_beats[id],
             stored_beats[id]
             ));
    end

    if (m_axi_rvalid && m_axi_rready) begin
      r_channel_beats++;
    end

    for (int client = 0; client < CLIENTS; client++) begin
      read_accept[client]  = 0;
      write_accept[client] = 0;

      // read requests
      if (rd_req_valid[client] && rd_req_ready[client]) begin
        request_t request;
        request = read_plan[client].pop_front();
        read_open[client].push_back(request);
        open_count[request.queue]++;
        read_accept[client] = 1;
        count_edges(request);
      end

      // read data
      if (rd_valid[client] && rd_ready[client]) begin
        logic [  1:0] status;
        logic [255:0] data;
        status = rd_status[2*client+:2];
        data   = rd_data[256*client+:256];
        if (read_open[client].size() == 0) begin
          fail($sformatf("client %0d read beat without a request", client));
        end else begin
          request_t request;
          request = read_open[client][0];
          if (!request.ok) begin
            if (status != 2'd1 || !rd_last[client])
              fail($sformatf(
                   "client %0d refused read %0d answered status %0d last %0d",
                   client,
                   request.serial,
                   status,
                   rd_last[client]
                   ));
            read_refusals++;
            read_beat[client] = request.beats;
          end else if (u_mem.read_log[client].size() == 0) begin
            fail($sformatf(
                 "client %0d read %0d beat %0d never read from memory",
                 client,
                 request.serial,
                 read_beat[client]
                 ));
            read_beat[client]++;
          end else begin
            beat_t entry;
            longint beat;
            bit bus;
            entry = u_mem.read_log[client].pop_front();
            beat  = request.addr / 32 + longint'(read_beat[client]);
            bus   = beat_error(beat, 0, u_mem.error_period) != 2'b00;
            if (entry.beat != beat || entry.user != request.queue)
              fail($sformatf(
                   "client %0d read %0d beat %0d fetched beat %h for queue %0d, wanted %h for %0d",
                   client,
                   request.serial,
                   read_beat[client],
                   entry.beat,
                   entry.user,
                   beat,
                   request.queue
                   ));
            if (data != entry.data)
              fail($sformatf(
                   "client %0d read %0d beat %0d data mismatch",
                   client,
                   request.serial,
                   read_beat[client]
                   ));
            if (status != (bus ? 2'd2 : 2'd0))
              fail($sformatf(
                   "client %0d read %0d beat %0d status %0d, wanted %0d",
                   client,
                   request.serial,
                   read_beat[client],
                   status,
                   bus ? 2 : 0
                   ));
            if (rd_last[client] != (read_beat[client] == request.beats - 1))
              fail($sformatf(
                   "client %0d read %0d beat %0d rd_last %0d",
                   client,
                   request.serial,
                   read_beat[client],
                   rd_last[client]
                   ));
            if (bus) read_bus++;
            read_beats_checked++;
            read_beat[client]++;
          end
          if (read_beat[client] >= request.beats) begin
            void'(read_open[client].pop_front());
            open_count[request.queue]--;
            read_beat[client] = 0;
            read_answers++;
            if (perf_phase != 0) perf_last[client] = cycle;
          end
          if (perf_phase != 0) begin
            if (perf_beats[client] == 0) perf_first[client] = cycle;
            perf_beats[client]++;
          end
        end
      end

      // write requests
      if (wr_req_valid[client] && wr_req_ready[client]) begin
        request_t request;
        request = write_plan[client].pop_front();
        write_open[client].push_back(request);
        open_count[request.queue]++;
        write_accept[client] = 1;
        count_edges(request);
        if (request.ok) begin
          for (int beat = 0; beat < request.beats; beat++) begin
            expect_t entry;
            entry.serial = request.serial;
            entry.beat   = request.addr / 32 + beat;
            entry.data   = write_data_of(client, request.serial, beat);
            entry.strb   = write_strb_of(client, request.serial, beat);
            entry.queue  = request.queue;
            write_expect[client].push_back(entry);
          end
        end
      end

      // write data
      if (wr_valid[client] && wr_ready[client]) begin
        request_t request;
        request = write_feed[client][0];
        if (request.ok) stored_beats[client]++;
        feed_beat[client]++;
        if (feed_beat[client] == request.beats) begin
          void'(write_feed[client].pop_front());
          feed_beat[client] = 0;
        end else if (feed_beat[client] == request.pause_after) begin
          feed_pause[client] = request.pause_cycles;
        end
      end

      // beats that reached memory, in AW order of the client's ID
      while (u_mem.write_log[client].size() != 0) begin
        beat_t entry;
        entry = u_mem.write_log[client].pop_front();
        if (write_expect[client].size() == 0) begin
          fail($sformatf("client %0d wrote beat %h that no request asked for", client, entry.beat));
        end else begin
          expect_t wanted;
          wanted = write_expect[client].pop_front();
          if (entry.beat != wanted.beat || entry.user != wanted.queue)
            fail($sformatf(
                 "client %0d write %0d went to beat %h for queue %0d, wanted %h for %0d",
                 client,
                 wanted.serial,
                 entry.beat,
                 entry.user,
                 wanted.beat,
                 wanted.queue
                 ));
          if (entry.data != wanted.data || entry.strb != wanted.strb)
            fail($sformatf(
                 "client %0d write %0d beat %h data or strobes differ",
                 client,
                 wanted.serial,
                 wanted.beat
                 ));
          write_beats_checked++;
        end
      end

      // write answers
      if (wr_resp_valid[client] && wr_resp_ready[client]) begin
        logic [1:0] status;
        status = wr_resp_status[2*client+:2];
        if (write_open[client].size() == 0) begin
          fail($sformatf("client %0d write answer without a request", client));
        end else begin
          request_t request;
          logic [1:0] wanted;
          bit bus;
          request = write_open[client].pop_front();
          open_count[request.queue]--;
          bus = 0;
          if (request.ok)
            for (int beat = 0; beat < request.beats; beat++)
            if (beat_error(request.addr / 32 + beat, 1, u_mem.error_period) != 2'b00) bus = 1;
          wanted = !request.ok ? 2'd1 : bus ? 2'd2 : 2'd0;
          if (status != wanted)
            fail($sformatf(
                 "client %0d write %0d answered %0d, wanted %0d",
                 client,
                 request.serial,
                 status,
                 wanted
                 ));
          if (request.ok && write_expect[client].size() != 0 &&
              write_expect[client][0].serial == request.serial)
            fail($sformatf(
                 "client %0d write %0d answered before all its beats were written",
                 client,
                 request.serial
                 ));
          if (!request.ok && (write_feed[client].size() != 0 &&
                              write_feed[client][0].serial == request.serial))
            fail($sformatf(
                 "client %0d refused write %0d answered before its data was taken",
                 client,
                 request.serial
                 ));
          write_answers++;
          if (!request.ok) write_refusals++;
          if (status == 2'd2) write_bus++;
        end
      end

      // drive the next cycle
      if (!rd_req_valid[client] || read_accept[client]) begin
        if (read_plan[client].size() != 0 && may_offer(
                client
            ) && chance(
                client, request_percent
            )) begin
          request_t request;
          request = read_plan[client][0];
          rd_req_valid[client] <= 1'b1;
          rd_req_queue[3*client+:3] <= request.queue;
          rd_req_region[client] <= request.region;
          rd_req_addr[40*client+:40] <= 40'(request.addr);
          rd_req_beats[12*client+:12] <= 12'(request.beats);
        end else begin
          rd_req_valid[client] <= 1'b0;
        end
      end
      rd_ready[client] <= chance(client, rd_ready_percent);

      if (!wr_req_valid[client] || write_accept[client]) begin
        if (write_plan[client].size() != 0 && chance(client, request_percent)) begin
          request_t request;
          request = write_plan[client][0];
          wr_req_valid[client] <= 1'b1;
          wr_req_queue[3*client+:3] <= request.queue;
          wr_req_region[client] <= request.region;
          wr_req_addr[40*client+:40] <= 40'(request.addr);
          wr_req_beats[12*client+:12] <= 12'(request.beats);
          if (fed_serial[client] != request.serial) begin
            write_feed[client].push_back(request);
            fed_serial[client] = request.serial;
          end
        end else begin
          wr_req_valid[client] <= 1'b0;
        end
      end

      // Data of a request is offered as soon as the request is, so a DUT
      // that waits for data before taking the request would hang here.
      if (!wr_valid[client] || wr_ready[client]) begin
        if (feed_pause[client] > 0) begin
          feed_pause[client]--;
          wr_valid[client] <= 1'b0;
          if (feed_pause[client] == 0) begin
            stall_resume_cycle = cycle;
            if (addressed_beats[client] != 16)
              fail($sformatf(
                   "client %0d had %0d beats addressed during its pause, wanted 16",
                   client,
                   addressed_beats[client]
                   ));
          end
        end else if (write_feed[client].size() != 0 && chance(client, wr_valid_percent)) begin
          request_t request;
          request = write_feed[client][0];
          wr_valid[client] <= 1'b1;
          wr_data[256*client+:256] <= write_data_of(client, request.serial, feed_beat[client]);
          wr_strb[32*client+:32] <= write_strb_of(client, request.serial, feed_beat[client]);
          wr_last[client] <= (feed_beat[client] == request.beats - 1);
        end else begin
          wr_valid[client] <= 1'b0;
        end
      end
      wr_resp_ready[client] <= chance(client, resp_ready_percent);
    end
  end

  // in the throughput test the other clients wait for client 1 to finish
  function automatic bit may_offer(input int client);
    if (mode != "perf") return 1;
    if (read_plan[client][0].serial == 1) return perf_phase_two_done();
    return client == 1 || perf_beats[1] >= 4000;
  endfunction

  function automatic bit perf_phase_two_done();
    if (perf_beats[1] < 4000) return 0;
    for (int client = 0; client <= 5; client++)
    if (client != 1 && perf_beats[client] < 1500) return 0;
    return 1;
  endfunction

  function automatic bit all_done();
    for (int client = 0; client < CLIENTS; client++) begin
      if (read_plan[client].size() != 0 || write_plan[client].size() != 0) return 0;
      if (read_open[client].size() != 0 || write_open[client].size() != 0) return 0;
      if (write_feed[client].size() != 0 || write_expect[client].size() != 0) return 0;
    end
    return 1;
  endfunction

  function automatic bit others_done();
    for (int client = 0; client < CLIENTS; client++) begin
      if (client == 3) continue;
      if (write_plan[client].size() != 0 || write_open[client].size() != 0) return 0;
    end
    return 1;
  endfunction

  // test sequence
  initial begin
    longint start;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("requests=%d", requests)) requests = 30;
    trace = $test$plusargs("trace");
    for (int stream = 0; stream <= CLIENTS; stream++)
    random_state[stream] = 32'(seed) * 32'h9e37_79b9 + 32'(stream) * 32'h85eb_ca6b + 32'd1;
    for (int client = 0; client < CLIENTS; client++) begin
      read_beat[client] = 0;
      feed_beat[client] = 0;
      feed_pause[client] = 0;
      stored_beats[client] = 0;
      addressed_beats[client] = 0;
      fed_serial[client] = -1;
      perf_first[client] = 0;
      perf_last[client] = 0;
      perf_beats[client] = 0;
    end
    for (int queue = 0; queue < QUEUES; queue++) open_count[queue] = 0;
    u_mem.random_state = 32'(seed) ^ 32'h9e37_79b9;

    rd_ready_percent = 70;
    wr_valid_percent = 80;
    resp_ready_percent = 70;
    request_percent = 50;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 400000;
    set_regions();
    if (mode == "random") begin
      u_mem.fixed_latency = 0;
      u_mem.ready_percent = 70;
      u_mem.gap_percent = 20;
      u_mem.stall_percent = 3;
      u_mem.error_period = 23;
      u_mem.interleave = 1;
      plan_random();
    end else if (mode == "fixed") begin
      u_mem.fixed_latency = 100;
      u_mem.error_period = 31;
      u_mem.interleave = 0;
      rd_ready_percent = 90;
      plan_random();
    end else if (mode == "stall") begin
      u_mem.fixed_latency = 0;
      u_mem.ready_percent = 80;
      u_mem.gap_percent = 10;
      u_mem.max_latency = 20;
      u_mem.aw_stall_percent = 4;
      u_mem.error_period = 0;
      wr_valid_percent = 100;
      resp_ready_percent = 100;
      request_percent = 100;
      plan_stall();
    end else if (mode == "perf") begin
      u_mem.fixed_latency = 100;
      u_mem.error_period = 0;
      u_mem.interleave = 0;
      rd_ready_percent = 100;
      request_percent = 100;
      perf_phase = 1;
      plan_perf();
    end else begin
      $display("FAIL unknown mode %s", mode);
      $finish;
    end

    // requests are offered while reset is still low
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;

    start = cycle;
    while (!all_done() && cycle - start < watchdog_cycles) begin
      @(posedge clk);
      if (mode == "stall" && stall_others_done_cycle < 0 && others_done())
        stall_others_done_cycle = cycle;
      if (mode == "stall" && feed_pause[3] > 0 && m_axi_awvalid && m_axi_awid == 4'd3 &&
          addressed_beats[3] >= 16)
        fail("client 3 got an AW for a burst it has not supplied");
    end

    if (!all_done()) begin
      fail($sformatf("watchdog: traffic not finished after %0d cycles", watchdog_cycles));
      for (int client = 0; client < CLIENTS; client++)
      $display(
          "  client %0d: plan %0d/%0d open %0d/%0d feed %0d expect %0d",
          client,
          read_plan[client].size(),
          write_plan[client].size(),
          read_open[client].size(),
          write_open[client].size(),
          write_feed[client].size(),
          write_expect[client].size()
      );
    end

    // quiet tail
    repeat (300) @(posedge clk);
    for (int client = 0; client < CLIENTS; client++) begin
      if (u_mem.read_log[client].size() != 0)
        fail($sformatf(
             "client %0d: %0d beats read from memory and never delivered",
             client,
             u_mem.read_log[client].size()
             ));
    end

    if (dma_queue_busy != '0) fail("dma_queue_busy still set after the last answer");
    if (u_mem.read_outstanding != 0 || u_mem.write_outstanding != 0)
      fail("bursts still outstanding at the end");

    // mode-specific figures
    if (mode == "stall") begin
      if (stall_resume_cycle < 0) fail("client 3 never resumed");
      else if (stall_others_done_cycle < 0 || stall_others_done_cycle > stall_resume_cycle)
        fail($sformatf(
             "other writers finished at %0d, after client 3 resumed at %0d",
             stall_others_done_cycle,
             stall_resume_cycle
             ));
      else
        $display(
            "stall: other writers done at cycle %0d, client 3 resumed at %0d",
            stall_others_done_cycle,
            stall_resume_cycle
        );
    end

    if (mode == "perf") report_perf();
    if (mode == "random" || mode == "fixed") begin
      $display(
          "edges: %0d at base, %0d at limit, %0d one beat over, %0d one beat under, %0d across 4 KB, %0d past the address top",
          edge_base_ok, edge_limit_ok, edge_one_over, edge_one_under, edge_page_cross_ok,
          edge_address_top);
      if (edge_base_ok == 0 || edge_limit_ok == 0 || edge_one_over == 0 || edge_one_under == 0 ||
          edge_page_cross_ok == 0 || edge_address_top == 0)
        fail("the requests missed one of the region or page edge cases");
    end

    errors += u_mem.errors;
    $display(
        "tf_dma %s seed %0d: %0d read and %0d write answers (%0d and %0d refused, %0d read beats BUS, %0d writes BUS), %0d read and %0d write beats checked, %0d cycles",
        mode, seed, read_answers, write_answers, read_refusals, write_refusals, read_bus,
        write_bus, read_beats_checked, write_beats_checked, cycle);
    $display("AW held by the memory for %0d cycles", u_mem.aw_held_cycles);

    if (read_answers == 0 && write_answers == 0) fail("no traffic");
    if (errors == 0) $display("PASS tf_dma %s seed %0d", mode, seed);
    else $display("FAIL tf_dma %s seed %0d: %0d errors", mode, seed, errors);
    $finish;
  end

  // Throughput at the fixed 100-cycle latency. The steady part of each
  // stream must carry one beat per cycle, so startup and the tail are left
  // out of the window.
  int perf_gap_cycles[CLIENTS];
  longint perf_window_beats[CLIENTS];
  longint shared_window_cycles = 0;
  longint shared_window_beats = 0;
  int read_outstanding_peak = 0;

  always @(posedge clk) begin
    if (perf_phase != 0 && rst_n) begin
      if (u_mem.read_outstanding > read_outstanding_peak)
        read_outstanding_peak = u_mem.read_outstanding;

      // client 1 alone, beats 300 to 3700 of its 4000
      if (perf_beats[1] >= 300 && perf_beats[1] < 3700) begin
        perf_window_beats[1] += (rd_valid[1] && rd_ready[1]) ? 1 : 0;
        if (!(rd_valid[1] && rd_ready[1])) perf_gap_cycles[1]++;
      end

      // clients 0, 2 to 5 together, while every one of them is mid-stream
      if (perf_beats[1] >= 4000 && perf_beats[0] >= 200 && perf_beats[0] < 1300 &&
          perf_beats[2] >= 200 && perf_beats[2] < 1300 && perf_beats[3] >= 200 &&
          perf_beats[3] < 1300 && perf_beats[4] >= 200 && perf_beats[4] < 1300 &&
          perf_beats[5] >= 200 && perf_beats[5] < 1300) begin
        shared_window_cycles++;
        shared_window_beats += (m_axi_rvalid && m_axi_rready) ? 1 : 0;
      end
    end
  end

  task automatic report_perf();
    real single_rate;
    real shared_rate;

    single_rate = real'(perf_window_beats[1]) / real'(perf_window_beats[1] + perf_gap_cycles[1]);
    shared_rate = (shared_window_cycles == 0) ? 0.0 :
        real'(shared_window_beats) / real'(shared_window_cycles);

    $display("perf: client 1 alone %0d beats in %0d cycles (%0.3f per cycle)",
             perf_window_beats[1], perf_window_beats[1] + perf_gap_cycles[1], single_rate);
    $display("perf: five 32-beat clients %0d R beats in %0d cycles (%0.3f per cycle)",
             shared_window_beats, shared_window_cycles, shared_rate);

    if (perf_window_beats[1] < 1000 || perf_gap_cycles[1] != 0)
      fail("client 1 did not sustain one read beat per cycle at 100 cycles latency");
    if (shared_window_cycles < 200 || shared_window_beats != shared_window_cycles)
      fail("the R channel was not kept busy by five clients at 100 cycles latency");

    $display("perf: at most %0d read bursts outstanding with all nine clients reading",
             read_outstanding_peak);
    if (read_outstanding_peak != 16)
      fail("the nine clients never brought the read bursts up to the limit of 16");
  endtask

endmodule
