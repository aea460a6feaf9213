// tf_dmp_job and tf_dmp_arb against a stand-in demapper and a load path
module tf_dmp_job_tb;

  `include "tf_defs.vh"

  localparam JW = TF_JOB_WIDTH;
  localparam longint WINDOW_BASE = 64'h12_0000_0000;
  localparam longint WINDOW_LIMIT = 64'h12_0100_0000;
  localparam int DEMAP_LATENCY = 7;
  localparam int DEMAP_DEPTH = 10;
  localparam int READ_REQUESTS_OPEN = 6;
  localparam int WATCHDOG = 2000000;

  string mode;
  int seed;
  int errors = 0;
  longint cycle = 0;
  int read_latency;
  bit stalls;
  bit load_traffic;

  bit clk = 0;
  bit rst_n = 0;
  always #1 clk = ~clk;

  task automatic fail(string text);
    $display("FAIL tf_dmp_job %s cycle %0d: %s", mode, cycle, text);
    errors++;
    if (errors > 20) $finish;
  endtask

  // DUT ports
  logic          job_valid;
  wire           job_ready;
  logic [JW-1:0] job_word;
  wire           unit_busy;

  wire           job_in_valid;
  wire           job_in_ready;
  wire  [ 255:0] job_in_symbols;
  wire  [   2:0] job_in_count;
  wire  [   2:0] job_in_modulation;
  wire  [   1:0] job_in_correction;
  wire           job_in_last;
  wire           job_out_valid;
  wire           job_out_ready;
  wire  [ 319:0] job_out_llr;
  wire  [   5:0] job_out_count;
  wire           job_out_last;

  logic          load_in_valid;
  wire           load_in_ready;
  logic [ 255:0] load_in_symbols;
  logic [   2:0] load_in_count;
  logic          load_in_last;
  wire           load_out_valid;
  logic          load_out_ready;
  wire  [ 319:0] load_out_llr;
  wire  [   5:0] load_out_count;
  wire           load_out_last;

  wire           dmp_in_valid;
  logic          dmp_in_ready;
  wire  [ 255:0] dmp_in_symbols;
  wire  [   2:0] dmp_in_count;
  wire  [   2:0] dmp_in_modulation;
  wire  [   1:0] dmp_in_correction;
  wire           dmp_in_owner;
  wire           dmp_in_last;
  logic          dmp_out_valid;
  wire           dmp_out_ready;
  logic [ 319:0] dmp_out_llr;
  logic [   5:0] dmp_out_count;
  logic          dmp_out_owner;
  logic          dmp_out_last;

  wire           rd_req_valid;
  logic          rd_req_ready;
  wire  [   2:0] rd_req_queue;
  wire           rd_req_region;
  wire  [  39:0] rd_req_addr;
  wire  [  11:0] rd_req_beats;
  logic          rd_valid;
  wire           rd_ready;
  logic [ 255:0] rd_data;
  logic          rd_last;
  logic [   1:0] rd_status;
  wire           wr_req_valid;
  logic          wr_req_ready;
  wire  [   2:0] wr_req_queue;
  wire           wr_req_region;
  wire  [  39:0] wr_req_addr;
  wire  [  11:0] wr_req_beats;
  wire           wr_valid;
  logic          wr_ready;
  wire  [ 255:0] wr_data;
  wire  [  31:0] wr_strb;
  wire           wr_last;
  logic          wr_resp_valid;
  wire           wr_resp_ready;
  logic [   1:0] wr_resp_status;

  wire           end_valid;
  logic          end_ready;
  wire  [   6:0] end_handle;
  wire  [   3:0] end_status;
  wire  [   4:0] end_half_iterations;
  wire  [  31:0] end_cycles;
  logic [   7:0] qm_abort_mask;

  tf_dmp_job #(
      .JOB_WIDTH(JW)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_valid          (job_valid),
      .job_ready          (job_ready),
      .job_word           (job_word),
      .unit_busy          (unit_busy),
      .job_in_valid       (job_in_valid),
      .job_in_ready       (job_in_ready),
      .job_in_symbols     (job_in_symbols),
      .job_in_count       (job_in_count),
      .job_in_modulation  (job_in_modulation),
      .job_in_correction  (job_in_correction),
      .job_in_last        (job_in_last),
      .job_out_valid      (job_out_valid),
      .job_out_ready      (job_out_ready),
      .job_out_llr        (job_out_llr),
      .job_out_count      (job_out_count),
      .job_out_last       (job_out_last),
      .dmp_rd_req_valid   (rd_req_valid),
      .dma_rd_req_ready   (rd_req_ready),
      .dmp_rd_req_queue   (rd_req_queue),
      .dmp_rd_req_region  (rd_req_region),
      .dmp_rd_req_addr    (rd_req_addr),
      .dmp_rd_req_beats   (rd_req_beats),
      .dma_rd_valid       (rd_valid),
      .dmp_rd_ready       (rd_ready),
      .dma_rd_data        (rd_data),
      .dma_rd_last        (rd_last),
      .dma_rd_status      (rd_status),
      .dmp_wr_req_valid   (wr_req_valid),
      .dma_wr_req_ready   (wr_req_ready),
      .dmp_wr_req_queue   (wr_req_queue),
      .dmp_wr_req_region  (wr_req_region),
      .dmp_wr_req_addr    (wr_req_addr),
      .dmp_wr_req_beats   (wr_req_beats),
      .dmp_wr_valid       (wr_valid),
      .dma_wr_ready       (wr_ready),
      .dmp_wr_data        (wr_data),
      .dmp_wr_strb        (wr_strb),
      .dmp_wr_last        (wr_last),
      .dma_wr_resp_valid  (wr_resp_valid),
      .dmp_wr_resp_ready  (wr_resp_ready),
      .dma_wr_resp_status (wr_resp_status),
      .end_valid          (end_valid),
      .end_ready          (end_ready),
      .end_handle         (end_handle),
      .end_status         (end_status),
      .end_half_iterations(end_half_iterations),
      .end_cycles         (end_cycles),
      .qm_abort_mask      (qm_abort_mask)
  );

  tf_dmp_arb u_arb (
      .clk               (clk),
      .rst_n             (rst_n),
      .load_in_valid     (load_in_valid),
      .load_in_ready     (load_in_ready),
      .load_in_symbols   (load_in_symbols),
      .load_in_count     (load_in_count),
      .load_in_modulation(3'd1),
      .load_in_correction(2'd0),
      .load_in_last      (load_in_last),
      .load_out_valid    (load_out_valid),
      .load_out_ready    (load_out_ready),
      .load_out_llr      (load_out_llr),
      .load_out_count    (load_out_count),
      .load_out_last     (load_out_last),
      .job_in_valid      (job_in_valid),
      .job_in_ready      (job_in_ready),
      .job_in_symbols    (job_in_symbols),
      .job_in_count      (job_in_count),
      .job_in_modulation (job_in_modulation),
      .job_in_correction (job_in_correction),
      .job_in_last       (job_in_last),
      .job_out_valid     (job_out_valid),
      .job_out_ready     (job_out_ready),
      .job_out_llr       (job_out_llr),
      .job_out_count     (job_out_count),
      .job_out_last      (job_out_last),
      .dmp_in_valid      (dmp_in_valid),
      .dmp_in_ready      (dmp_in_ready),
      .dmp_in_symbols    (dmp_in_symbols),
      .dmp_in_count      (dmp_in_count),
      .dmp_in_modulation (dmp_in_modulation),
      .dmp_in_correction (dmp_in_correction),
      .dmp_in_owner      (dmp_in_owner),
      .dmp_in_last       (dmp_in_last),
      .dmp_out_valid     (dmp_out_valid),
      .dmp_out_ready     (dmp_out_ready),
      .dmp_out_llr       (dmp_out_llr),
      .dmp_out_count     (dmp_out_count),
      .dmp_out_owner     (dmp_out_owner),
      .dmp_out_last      (dmp_out_last)
  );

  // Memory contents and the stand-in demapper's byte function

  function automatic logic [63:0] symbol_at(longint address);
    logic [63:0] value;
    value = 64'(address) * 64'h9E37_79B9_7F4A_7C15;
    value = value ^ (value >> 29);
    return value * 64'hBF58_476D_1CE4_E5B9;
  endfunction

  function automatic logic [7:0] llr_of(logic [63:0] symbol, int position, int modulation,
                                        int correction);
    logic [63:0] value;
    value = symbol ^ (64'(position) << 56) ^ (64'(modulation) << 40) ^ 64'(correction);
    value = value ^ (value >> 31);
    value = value * 64'h94D0_49BB_1331_11EB;
    return value[63:56] ^ value[7:0];
  endfunction

  // stand-in demapper, fixed latency and a bounded number of groups inside

  typedef struct {
    longint due;
    logic [319:0] llr;
    logic [5:0] count;
    bit owner;
    bit last;
  } demap_group_t;
  demap_group_t demap_pipe[$];

  function automatic demap_group_t demap(logic [255:0] symbols, int count, int modulation,
                                         int correction, bit owner, bit last);
    demap_group_t group;
    int bits = 2 * (modulation + 1);
    group.llr = '0;
    for (int symbol = 0; symbol < count; symbol++) begin
      for (int position = 0; position < bits; position++) begin
        group.llr[8*(symbol*bits+position)+:8] =
            llr_of(symbols[64*symbol+:64], position, modulation, correction);
      end
    end
    // bytes past the count are not defined by the demapper
    for (int position = count * bits; position < 40; position++) group.llr[8*position+:8] = 8'hA5;
    group.count = 6'(count * bits);
    group.owner = owner;
    group.last  = last;
    group.due   = cycle + DEMAP_LATENCY;
    return group;
  endfunction

  // DMA client model

  typedef struct {
    longint addr;
    int beats;
    bit ok;
    longint accepted;
    int served;
  } request_t;
  request_t read_requests[$];
  request_t write_requests[$];
  int write_beat_index = 0;
  typedef struct {
    longint due;
    logic [1:0] status;
  } response_t;
  response_t responses[$];

  // bytes written per job, address to value
  logic [7:0] written[longint];

  // current job
  typedef struct {
    int handle;
    int modulation;
    int correction;
    int e;
    longint in_addr;
    longint out_addr;
    longint bus_read_beat;
    int bus_write_request;
    longint abort_cycle;
    int abort_after_reads;
    int abort_after_writes;
    bit abort_at_end;
    int expected_status;
  } job_t;
  job_t job;
  bit job_running = 0;
  bit job_ended = 0;
  int write_request_count = 0;
  int chunk_symbols = 0;
  longint symbols_fed = 0;
  longint first_feed = -1;
  longint last_feed = -1;
  longint job_start = 0;
  int end_status_seen;
  int end_cycles_seen;
  longint end_cycle;
  longint end_offer_cycle;
  longint job_taken_cycle;
  int read_request_count = 0;
  longint abort_seen_cycle;
  longint late_requests;
  bit rd_req_held = 0;
  bit wr_req_held = 0;

  // load path model, numbered groups checked in order at the output
  int load_sent = 0;
  int load_received = 0;
  int load_groups_in_grant = 0;

  function automatic bit in_window(longint addr, int beats);
    return beats > 0 && addr >= WINDOW_BASE && addr + 32 * longint'(beats) <= WINDOW_LIMIT;
  endfunction

  int reads_open = 0;
  int jobs_run = 0;
  bit unit_held = 0;

  // One cycle. Handshakes of the cycle that ends at this edge are taken from
  // the values before the edge, then the inputs of the next cycle are set.
  task automatic step();
    // job handshake
    if (job_valid && job_ready) begin
      job_valid <= 1'b0;
      job_taken_cycle = cycle;
    end

    // read requests
    if (rd_req_valid && rd_req_ready) begin
      request_t request;
      request.addr = longint'(rd_req_addr);
      request.beats = int'(rd_req_beats);
      request.ok = in_window(request.addr, request.beats);
      request.accepted = cycle;
      request.served = 0;
      if (rd_req_queue != job.handle[6:4] || rd_req_region != TF_DMA_REGION_WINDOW)
        fail("read request with the wrong queue or region");
      if (rd_req_addr[4:0] != 5'd0) fail("unaligned read request");
      if (request.beats > 256) fail($sformatf("read request of %0d beats", request.beats));
      read_requests.push_back(request);
      reads_open++;
      read_request_count++;
      if (read_request_count == job.abort_after_reads && job.abort_cycle < 0)
        job.abort_cycle = cycle;
    end

    // read beats
    if (rd_valid && rd_ready) begin
      read_requests[0].served++;
      if (rd_last) begin
        void'(read_requests.pop_front());
        reads_open--;
      end
    end

    // demapper input, from the arbiter
    if (dmp_in_valid && dmp_in_ready) begin
      demap_pipe.push_back(demap(
                           dmp_in_symbols,
                           int'(dmp_in_count),
                           int'(dmp_in_modulation),
                           int'(dmp_in_correction),
                           dmp_in_owner,
                           dmp_in_last
                           ));
      if (dmp_in_count == 0 || dmp_in_count > 4) fail("group count out of range");
      if (dmp_in_owner) begin
        // demap job groups: symbols against memory, chunk length
        chunk_symbols += int'(dmp_in_count);
        symbols_fed += longint'(dmp_in_count);
        if (first_feed < 0) first_feed = cycle;
        last_feed = cycle;
        if (dmp_in_last) begin
          if (chunk_symbols > 1024) fail($sformatf("chunk of %0d symbols", chunk_symbols));
          chunk_symbols = 0;
        end
      end else begin
        load_sent++;
        if (load_in_last) load_groups_in_grant = 0;
        else load_groups_in_grant++;
      end
      if (dmp_in_owner && load_in_valid && u_arb.arb_active == 1'b0)
        fail("demap job granted while the load path waited");
    end

    // demapper output
    if (dmp_out_valid && dmp_out_ready) void'(demap_pipe.pop_front());
    if (load_out_valid && load_out_ready) begin
      if (load_out_llr[7:0] != llr_of(
              symbol_at(64'h7700_0000 + 4 * longint'(load_received)), 0, 1, 0
          ))
        fail($sformatf("load group %0d came back wrong", load_received));
      load_received++;
    end

    // write requests
    if (wr_req_valid && wr_req_ready) begin
      request_t request;
      request.addr = longint'(wr_req_addr);
      request.beats = int'(wr_req_beats);
      request.ok = in_window(request.addr, request.beats);
      request.accepted = cycle;
      request.served = 0;
      if (wr_req_queue != job.handle[6:4] || wr_req_region != TF_DMA_REGION_WINDOW)
        fail("write request with the wrong queue or region");
      write_requests.push_back(request);
      write_request_count++;
      if (write_request_count == job.abort_after_writes && job.abort_cycle < 0)
        job.abort_cycle = cycle;
    end

    // Requests raised after the unit saw the abort. A request shown before
    // and not yet taken is not new.
    if (job_running && unit_busy && abort_seen_cycle < 0 && qm_abort_mask[job.handle[6:4]])
      abort_seen_cycle = cycle;
    if (abort_seen_cycle >= 0 && cycle > abort_seen_cycle) begin
      if (rd_req_valid && !rd_req_held) late_requests++;
      if (wr_req_valid && !wr_req_held) late_requests++;
    end
    rd_req_held = rd_req_valid && !rd_req_ready;
    wr_req_held = wr_req_valid && !wr_req_ready;

    // write beats
    if (wr_valid && wr_ready) begin
      request_t request = write_requests[0];
      bit final_beat = (request.served == request.beats - 1);
      if (wr_last != final_beat) fail("wr_last does not match the request length");
      if (request.ok) begin
        for (int index = 0; index < 32; index++) begin
          if (wr_strb[index]) begin
            longint address = request.addr + 32 * longint'(request.served) + index;
            if (address < job.out_addr || address >= job.out_addr + job.e)
              fail($sformatf("byte written at %h outside the output", address));
            else if (written.exists(address)) fail($sformatf("byte %h written twice", address));
            written[address] = wr_data[8*index+:8];
          end
        end
      end
      write_requests[0].served++;
      if (final_beat) begin
        response_t response;
        response.due = cycle + 5 + $urandom_range(0, stalls ? 20 : 0);
        response.status = !request.ok ? TF_DMA_STATUS_REGION :
            (write_request_count - write_requests.size() == job.bus_write_request) ?
            TF_DMA_STATUS_BUS : TF_DMA_STATUS_OK;
        responses.push_back(response);
        void'(write_requests.pop_front());
      end
    end
    if (wr_resp_valid && wr_resp_ready) void'(responses.pop_front());

    // end report, offered first at end_offer_cycle
    if (end_valid && end_offer_cycle < 0) begin
      end_offer_cycle = cycle;
      if (job.abort_at_end && job.abort_cycle < 0) job.abort_cycle = cycle;
    end
    if (end_valid && end_ready) begin
      if (job_ended) fail("second end report");
      job_ended = 1;
      end_status_seen = int'(end_status);
      end_cycles_seen = int'(end_cycles);
      end_cycle = cycle;
      if (end_handle != job.handle[6:0]) fail("end report with the wrong handle");
      if (end_half_iterations != 0) fail("end report with half-iterations");
    end
    // busy from the cycle after the job handshake to the end handshake
    if (unit_busy != unit_held)
      fail($sformatf(
           "unit_busy %0d while the unit %0s a job", unit_busy, unit_held ? "holds" : "holds no"));
    if (job_valid && job_ready) unit_held = 1;
    if (end_valid && end_ready) unit_held = 0;

    // inputs of the next cycle
    rd_req_ready <= reads_open < READ_REQUESTS_OPEN && (!stalls || $urandom_range(0, 3) != 0);
    wr_req_ready <= !stalls || $urandom_range(0, 3) != 0;
    if (!rd_valid || rd_ready) begin
      rd_valid <= 1'b0;
      if (read_requests.size() > 0 && (!stalls || $urandom_range(0, 4) != 0)) begin
        request_t request = read_requests[0];
        if (cycle >= request.accepted + read_latency + request.served) begin
          longint beat_addr = request.addr + 32 * longint'(request.served);
          rd_valid <= 1'b1;
          rd_last <= !request.ok || request.served == request.beats - 1;
          rd_status <= !request.ok ? TF_DMA_STATUS_REGION :
              (beat_addr / 32 == job.bus_read_beat) ? TF_DMA_STATUS_BUS : TF_DMA_STATUS_OK;
          for (int symbol = 0; symbol < 4; symbol++)
          rd_data[64*symbol+:64] <= symbol_at(beat_addr + 8 * symbol);
        end
      end
    end
    wr_ready <= write_requests.size() > 0 && (!stalls || $urandom_range(0, 3) != 0);
    wr_resp_valid <= responses.size() > 0 && cycle >= responses[0].due;
    if (responses.size() > 0) wr_resp_status <= responses[0].status;
    end_ready <= (!stalls || $urandom_range(0, 2) != 0) &&
        !(job.abort_at_end && (end_offer_cycle < 0 || cycle < end_offer_cycle + 8));
    qm_abort_mask <= (job_running && job.abort_cycle >= 0 && cycle >= job.abort_cycle &&
                      !job_ended) ? (8'd1 << job.handle[6:4]) : 8'd0;

    // stand-in demapper
    dmp_in_ready <= demap_pipe.size() < DEMAP_DEPTH && (!stalls || $urandom_range(0, 5) != 0);
    if (!dmp_out_valid || dmp_out_ready) begin
      dmp_out_valid <= 1'b0;
      if (demap_pipe.size() > 0 && demap_pipe[0].due <= cycle) begin
        dmp_out_valid <= 1'b1;
        dmp_out_llr   <= demap_pipe[0].llr;
        dmp_out_count <= demap_pipe[0].count;
        dmp_out_owner <= demap_pipe[0].owner;
        dmp_out_last  <= demap_pipe[0].last;
      end
    end

    // load path
    if (load_in_valid && load_in_ready) begin
      load_in_valid <= 1'b0;
    end
    if (load_traffic && (!load_in_valid || load_in_ready) && $urandom_range(0, 30) == 0) begin
      int number = load_sent;
      load_in_valid <= 1'b1;
      for (int symbol = 0; symbol < 4; symbol++)
      load_in_symbols[64*symbol+:64] <= symbol_at(64'h7700_0000 + 4 * longint'(number));
      load_in_count <= 3'd1;
      load_in_last  <= $urandom_range(0, 3) == 0;
    end
    load_out_ready <= !stalls || $urandom_range(0, 3) != 0;
  endtask

  // Checks of one finished job
  task automatic check_job();
    int bits = 2 * (job.modulation + 1);
    int symbols = job.e / bits;
    int expected_status = job.expected_status;

    // An abort that the unit sees before it offers the end turns an OK job
    // into an ABORTED one.
    if (expected_status == TF_STATUS_OK && abort_seen_cycle >= 0 &&
        (end_offer_cycle < 0 || abort_seen_cycle < end_offer_cycle))
      expected_status = TF_STATUS_ABORTED;
    if ((job.abort_after_reads > 0 || job.abort_after_writes > 0 || job.abort_at_end) &&
        abort_seen_cycle < 0)
      fail("the abort of the job was never raised");
    if (late_requests != 0) fail($sformatf("%0d requests raised after the abort", late_requests));

    if (end_status_seen != expected_status) begin
      fail($sformatf(
           "job of E %0d modulation %0d ended with status %0d, expected %0d",
           job.e,
           job.modulation,
           end_status_seen,
           expected_status
           ));
    end

    if (expected_status == TF_STATUS_OK) begin
      int wrong = 0;
      for (int symbol = 0; symbol < symbols; symbol++) begin
        for (int position = 0; position < bits; position++) begin
          longint address = job.out_addr + longint'(symbol * bits + position);
          logic [7:0] expected = llr_of(
              symbol_at(
                  job.in_addr + 8 * longint'(symbol)
              ),
              position,
              job.modulation,
              job.correction
          );
          if (!written.exists(address) || written[address] != expected) wrong++;
        end
      end
      if (wrong != 0) fail($sformatf("%0d of %0d output bytes missing or wrong", wrong, job.e));
      if (written.size() != job.e)
        fail($sformatf("%0d bytes written, expected %0d", written.size(), job.e));
      if (end_cycles_seen != int'(end_offer_cycle - job_taken_cycle))
        fail($sformatf(
             "end cycles %0d, the end was offered after %0d",
             end_cycles_seen,
             end_offer_cycle - job_taken_cycle
             ));
    end else begin
      // what a stopped job wrote is still its own output
      int wrong = 0;
      if (end_cycles_seen != 0) fail("end cycles of a failed job are not 0");
      foreach (written[address]) begin
        longint offset = address - job.out_addr;
        logic [7:0] expected = llr_of(
            symbol_at(
                job.in_addr + 8 * (offset / bits)
            ),
            int'(offset % bits),
            job.modulation,
            job.correction
        );
        if (written[address] != expected) wrong++;
      end
      if (wrong != 0) fail($sformatf("%0d bytes of a stopped job written wrong", wrong));
    end

    if (read_requests.size() != 0 || write_requests.size() != 0 || responses.size() != 0)
      fail("job ended with DMA transactions open");
  endtask

  task automatic run_job(job_t setting);
    logic [JW-1:0] word = '0;
    job = setting;
    written.delete();
    job_ended = 0;
    end_offer_cycle = -1;
    write_request_count = 0;
    read_request_count = 0;
    abort_seen_cycle = -1;
    late_requests = 0;
    first_feed = -1;
    symbols_fed = 0;

    word[6:0] = 7'(setting.handle);
    word[TF_JOB_DESC_LSB+:2] = TF_OP_DEMAP;
    word[TF_JOB_DESC_LSB+TF_D0_FORMAT_LSB+:2] = TF_FORMAT_SYMBOLS;
    word[TF_JOB_DESC_LSB+TF_D0_MOD_LSB+:3] = 3'(setting.modulation);
    word[TF_JOB_DESC_LSB+32*TF_DW_E+:20] = 20'(setting.e);
    word[TF_JOB_DESC_LSB+32*TF_DW_IN_LO+:32] = setting.in_addr[31:0];
    word[TF_JOB_DESC_LSB+32*TF_DW_IN_HI+:8] = setting.in_addr[39:32];
    word[TF_JOB_DESC_LSB+32*TF_DW_OUT_LO+:32] = setting.out_addr[31:0];
    word[TF_JOB_DESC_LSB+32*TF_DW_OUT_HI+:8] = setting.out_addr[39:32];
    word[TF_JOB_SET_LSB+TF_SET_CORR_LSB+:2] = 2'(setting.correction);

    if (setting.abort_cycle >= 0) job.abort_cycle = cycle + setting.abort_cycle;
    @(negedge clk);
    job_word = word;
    job_valid = 1'b1;
    job_running = 1;
    job_taken_cycle = -10;

    while (!job_ended && cycle < WATCHDOG) @(negedge clk);
    if (!job_ended) fail("job did not end (cycle watchdog)");
    repeat (3) @(negedge clk);
    job_running = 0;

    check_job();
    jobs_run++;
    $display("job %0d: modulation %0d, E %0d, status %0d, %0d symbols fed, %0d write requests",
             jobs_run, job.modulation, job.e, end_status_seen, symbols_fed, write_request_count);
  endtask

  function automatic job_t plain_job(int modulation, int symbols);
    job_t setting;
    setting.handle = $urandom_range(0, 127);
    setting.modulation = modulation;
    setting.correction = $urandom_range(0, 2);
    setting.e = 2 * (modulation + 1) * symbols;
    setting.in_addr = WINDOW_BASE + 32 * longint'($urandom_range(0, 4096));
    setting.out_addr = WINDOW_BASE + 64'h80_0000 + 32 * longint'($urandom_range(0, 4096));
    setting.bus_read_beat = -1;
    setting.bus_write_request = -1;
    setting.abort_cycle = -1;
    setting.abort_after_reads = 0;
    setting.abort_after_writes = 0;
    setting.abort_at_end = 0;
    setting.expected_status = TF_STATUS_OK;
    return setting;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      step();
      cycle <= cycle + 1;
    end
  end

  initial begin
    static int sizes[] = '{1, 2, 3, 4, 5, 7, 8, 31, 255, 1023, 1024, 1025, 2500, 4099};
    job_t setting;
    if (!$value$plusargs("mode=%s", mode)) mode = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    read_latency = 20;
    stalls = 1;
    load_traffic = 1;
    if (mode == "perf") begin
      read_latency = 100;
      stalls = 0;
      load_traffic = 0;
    end

    job_valid = 0;
    job_word = '0;
    load_in_valid = 0;
    load_in_symbols = '0;
    load_in_count = 0;
    load_in_last = 0;
    load_out_ready = 0;
    dmp_in_ready = 0;
    dmp_out_valid = 0;
    dmp_out_llr = '0;
    dmp_out_count = 0;
    dmp_out_owner = 0;
    dmp_out_last = 0;
    rd_req_ready = 0;
    rd_valid = 0;
    rd_data = '0;
    rd_last = 0;
    rd_status = 0;
    wr_req_ready = 0;
    wr_ready = 0;
    wr_resp_valid = 0;
    wr_resp_status = 0;
    end_ready = 0;
    qm_abort_mask = 0;
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1;

    if (mode == "basic") begin
      foreach (sizes[index]) begin
        for (int modulation = 0; modulation < 5; modulation++) begin
          if (sizes[index] > 1100 && modulation != index % 5) continue;
          run_job(plain_job(modulation, sizes[index]));
        end
      end
      for (int count = 0; count < 20; count++) begin
        run_job(plain_job($urandom_range(0, 4), $urandom_range(1, 3000)));
      end
      if (load_received == 0) fail("the load path never got the demapper");
    end else if (mode == "errors") begin

      // input refused at its third chunk
      setting = plain_job(1, 4000);
      setting.in_addr = WINDOW_LIMIT - 8 * 2100;
      setting.in_addr = setting.in_addr - setting.in_addr % 32;
      setting.expected_status = TF_STATUS_WINDOW;
      run_job(setting);

      // input refused at once
      setting = plain_job(2, 100);
      setting.in_addr = WINDOW_BASE - 64;
      setting.expected_status = TF_STATUS_WINDOW;
      run_job(setting);

      // output refused
      setting = plain_job(0, 700);
      setting.out_addr = WINDOW_LIMIT - 1024;
      setting.expected_status = TF_STATUS_WINDOW;
      run_job(setting);

      // bus error on a read beat of the second chunk
      setting = plain_job(3, 3000);
      setting.bus_read_beat = setting.in_addr / 32 + 300;
      setting.expected_status = TF_STATUS_BUS;
      run_job(setting);

      // bus error on the second write
      setting = plain_job(4, 1500);
      setting.bus_write_request = 1;
      setting.expected_status = TF_STATUS_BUS;
      run_job(setting);

      // abort early in a long job
      setting = plain_job(1, 60000);
      setting.abort_cycle = 200;
      setting.expected_status = TF_STATUS_ABORTED;
      run_job(setting);

      // a good job afterwards
      run_job(plain_job(2, 2000));
    end else if (mode == "abort") begin

      // 16-QAM in four chunks, aborted after its last read request was taken
      setting = plain_job(1, 4000);
      setting.abort_after_reads = 4;
      run_job(setting);
      if (write_request_count != 0) fail("write request of a job aborted before its first beat");

      // aborted after the write request of its first chunk
      setting = plain_job(3, 3500);
      setting.abort_after_writes = 1;
      run_job(setting);
      if (write_request_count != 1) fail($sformatf("%0d write requests", write_request_count));

      // aborted after the write request of its last chunk
      setting = plain_job(0, 2100);
      setting.abort_after_writes = 3;
      run_job(setting);

      // aborted in the cycle that the job is taken
      setting = plain_job(2, 1500);
      setting.abort_cycle = 0;
      run_job(setting);
      if (read_request_count != 0) fail("read request of a job aborted at its start");

      // aborted while its end waits, so it keeps its own status
      setting = plain_job(4, 900);
      setting.abort_at_end = 1;
      run_job(setting);

      // a good job afterwards
      run_job(plain_job(1, 1500));
    end else begin
      // 16-QAM, read bound at four symbols per cycle
      real rate;
      setting = plain_job(1, 40000);
      run_job(setting);
      rate = real'(symbols_fed) / real'(last_feed - first_feed + 1);
      $display("16-QAM: %0d symbols fed in %0d cycles, %.3f symbols per cycle", symbols_fed,
               last_feed - first_feed + 1, rate);
      if (rate < 3.8) fail($sformatf("16-QAM rate %.3f below 3.8 symbols per cycle", rate));

      // 1024-QAM, write bound at 32 LLRs per cycle
      setting = plain_job(4, 20000);
      run_job(setting);
      rate = real'(setting.e) / real'(end_cycle - job_taken_cycle);
      $display("1024-QAM: %0d LLRs in %0d cycles, %.2f LLRs per cycle", setting.e,
               end_cycle - job_taken_cycle, rate);
      if (rate < 30.0) fail($sformatf("1024-QAM rate %.2f below 30 LLRs per cycle", rate));
    end

    if (errors == 0) $display("PASS tf_dmp_job %s seed %0d", mode, seed);
    else $display("FAIL tf_dmp_job %s seed %0d: %0d errors", mode, seed, errors);
    $finish;
  end

endmodule
