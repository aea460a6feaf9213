// tf_qm_cpl against the completion ring rules of doc/interface.rst

module tf_qm_cpl_tb;

  import tf_tb_pkg::*;

  localparam longint WATCHDOG_CYCLES = 60000;
  localparam int PORT_BAD = 0;
  localparam int PORT_END = 1;
  localparam int PORT_ABORT = 2;

  logic clk = 1'b0;
  // power-on reset, asserted before the first edge
  logic rst_n = 1'b0;
  longint cycle = 0;
  longint max_cycles = WATCHDOG_CYCLES;

  always #1.3 clk = !clk;

  // job ports
  logic          bad_valid = 1'b0;
  wire           bad_ready;
  logic  [  6:0] bad_handle = 7'd0;
  logic          end_valid = 1'b0;
  wire           end_ready;
  logic  [  6:0] end_handle = 7'd0;
  logic  [  3:0] end_status = 4'd0;
  logic  [  4:0] end_half_iterations = 5'd0;
  logic  [ 31:0] end_cycles = 32'd0;
  logic          abort_valid = 1'b0;
  wire           abort_ready;
  logic  [  6:0] abort_handle = 7'd0;
  logic          table_write_valid = 1'b0;
  logic  [  6:0] table_write_handle = 7'd0;
  logic  [ 43:0] table_write_data = 44'd0;

  // ring settings and queue resets
  logic  [279:0] cpl_base = '0;
  logic  [ 31:0] cpl_size = '0;
  logic  [  7:0] pointer_clear = 8'd0;
  logic  [  7:0] reset_done = 8'd0;

  // DMA write port
  wire           wr_req_valid;
  logic          wr_req_ready = 1'b0;
  wire   [  2:0] wr_req_queue;
  wire           wr_req_region;
  wire   [ 39:0] wr_req_addr;
  wire   [ 11:0] wr_req_beats;
  wire           wr_valid;
  logic          wr_ready = 1'b0;
  wire   [255:0] wr_data;
  wire   [ 31:0] wr_strb;
  wire           wr_last;
  logic          wr_resp_valid = 1'b0;
  wire           wr_resp_ready;
  logic  [  1:0] wr_resp_status = 2'd0;

  wire   [ 95:0] cpl_tail;
  wire           free_a_valid;
  wire   [  6:0] free_a_handle;
  wire           free_b_valid;
  wire   [  6:0] free_b_handle;
  wire           done_valid;
  wire   [  2:0] done_queue;
  wire           error_valid;
  wire   [  2:0] error_queue;
  wire   [  1:0] error_cause;

  tf_qm_cpl u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .bad_valid          (bad_valid),
      .bad_ready          (bad_ready),
      .bad_handle         (bad_handle),
      .end_valid          (end_valid),
      .end_ready          (end_ready),
      .end_handle         (end_handle),
      .end_status         (end_status),
      .end_half_iterations(end_half_iterations),
      .end_cycles         (end_cycles),
      .abort_valid        (abort_valid),
      .abort_ready        (abort_ready),
      .abort_handle       (abort_handle),
      .table_write_valid  (table_write_valid),
      .table_write_handle (table_write_handle),
      .table_write_data   (table_write_data),
      .qm_cpl_base        (cpl_base),
      .qm_cpl_size        (cpl_size),
      .qm_pointer_clear   (pointer_clear),
      .qm_queue_reset_done(reset_done),
      .qm_wr_req_valid    (wr_req_valid),
      .dma_wr_req_ready   (wr_req_ready),
      .qm_wr_req_queue    (wr_req_queue),
      .qm_wr_req_region   (wr_req_region),
      .qm_wr_req_addr     (wr_req_addr),
      .qm_wr_req_beats    (wr_req_beats),
      .qm_wr_valid        (wr_valid),
      .dma_wr_ready       (wr_ready),
      .qm_wr_data         (wr_data),
      .qm_wr_strb         (wr_strb),
      .qm_wr_last         (wr_last),
      .dma_wr_resp_valid  (wr_resp_valid),
      .qm_wr_resp_ready   (wr_resp_ready),
      .dma_wr_resp_status (wr_resp_status),
      .cpl_tail           (cpl_tail),
      .free_a_valid       (free_a_valid),
      .free_a_handle      (free_a_handle),
      .free_b_valid       (free_b_valid),
      .free_b_handle      (free_b_handle),
      .cpl_done_valid     (done_valid),
      .cpl_done_queue     (done_queue),
      .cpl_error_valid    (error_valid),
      .cpl_error_queue    (error_queue),
      .cpl_error_cause    (error_cause)
  );

  typedef struct {
    int          port;
    longint      table_cycle;
    logic [6:0]  handle;
    logic [3:0]  status;
    logic [4:0]  half_iterations;
    logic [31:0] cycles;
    logic [31:0] tag;
    logic [11:0] index;
  } job_t;

  typedef struct {
    job_t   job;
    logic [255:0] record;
    longint due;
    logic [1:0] status;
  } write_t;

  // cycle watchdog, +max_cycles=N
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("FAIL qm_cpl: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // stimulus knobs, set by the test sequence
  int req_ready_percent = 100;
  int data_delay_max = 4;
  int resp_latency_max = 20;
  int error_percent = 0;
  bit req_hold = 1'b0;
  bit data_hold = 1'b0;
  bit resp_hold = 1'b0;
  logic [1:0] planned_status[logic [6:0]];

  // model
  job_t to_send[$];
  job_t staged[3][$];
  job_t accepted[$];
  write_t requested[$];
  write_t open_writes[$];
  bit busy_handle[128] = '{default: 1'b0};
  logic [11:0] slot[8] = '{default: 12'd0};
  bit phase[8] = '{default: 1'b1};
  logic [11:0] tail[8] = '{default: 12'd0};
  bit broken[8] = '{default: 1'b0};
  int written[8] = '{default: 0};
  int dropped[8] = '{default: 0};
  int completed[8] = '{default: 0};
  int errors_seen[8] = '{default: 0};
  int waits_at_error = 0;
  int drops_after_wait = 0;
  bit waiting_at_error[128] = '{default: 1'b0};
  longint last_error_cycle[8] = '{default: 0};

  function automatic logic [11:0] ring_mask(int queue);
    logic [3:0] size = cpl_size[4*queue+:4];
    return (size >= 4'd12) ? 12'hFFF : 12'((1 << size) - 1);
  endfunction

  function automatic logic [255:0] expected_record(job_t job, bit record_phase);
    logic [31:0] word0;
    word0 = {record_phase, 10'd0, job.half_iterations, 5'd0, job.handle[6:4], 4'd0, job.status};
    return {128'd0, job.cycles, {20'd0, job.index}, job.tag, word0};
  endfunction

  function automatic int queue_jobs(int queue);
    int count = 0;
    for (int entry = 0; entry < 16; entry++) count += busy_handle[16*queue+entry];
    return count;
  endfunction

  always @(posedge clk) begin
    automatic bit [7:0] broken_next;
    if (rst_n) begin
      broken_next = 8'(0);
      for (int queue = 0; queue < 8; queue++) begin
        check_eq($sformatf("CPL_TAIL of queue %0d", queue), cpl_tail[12*queue+:12], tail[queue]);
        broken_next[queue] = broken[queue];
      end

      // records taken, in the order of the request FIFO
      if (bad_valid && bad_ready) accepted.push_back(staged[PORT_BAD].pop_front());
      if (end_valid && end_ready) accepted.push_back(staged[PORT_END].pop_front());
      if (abort_valid && abort_ready) accepted.push_back(staged[PORT_ABORT].pop_front());
      check(int'(bad_valid && bad_ready) + int'(end_valid && end_ready) +
                int'(abort_valid && abort_ready) <= 1, "more than one job port taken in a cycle");

      // write requests: the next record, to the next slot of a healthy ring
      if (wr_req_valid && wr_req_ready) begin
        automatic int queue = int'(wr_req_queue);
        automatic write_t write;
        if (broken[queue]) begin
          fail($sformatf("write request of queue %0d at 0x%0h, %0d cycles after the error response that broke its ring",
                         queue, wr_req_addr, cycle - last_error_cycle[queue]));
        end
        if (accepted.size() == 0) begin
          fail($sformatf("write request of queue %0d with no record waiting", queue));
        end else begin
          write.job = accepted.pop_front();
          check_eq("queue of the write request", queue, int'(write.job.handle[6:4]));
          check_eq($sformatf("address of the record of handle %0h", write.job.handle), wr_req_addr,
                   {cpl_base[35*queue+:35] + {23'd0, slot[queue]}, 5'd0});
          check_eq("beats of a record write", wr_req_beats, 1);
          check_eq("region of a record write", wr_req_region, TF_DMA_REGION_WINDOW);
          write.record = expected_record(write.job, phase[queue]);
          write.due = cycle + longint'(random_range(1, data_delay_max));
          requested.push_back(write);
          if (slot[queue] == ring_mask(queue)) phase[queue] = !phase[queue];
          slot[queue] = (slot[queue] + 12'd1) & ring_mask(queue);
          written[queue]++;
        end
      end

      // data beats, only for a request already taken
      if (wr_valid && wr_ready) begin
        automatic write_t write;
        if (requested.size() == 0) begin
          fail("record beat taken with no request waiting for it");
        end else begin
          write = requested.pop_front();
          check(wr_data == write.record, $sformatf("record of handle %0h: got %h, expected %h",
                                                   write.job.handle, wr_data, write.record));
          check(wr_last && wr_strb == '1, "record beat without wr_last or with a partial strobe");
          write.due = cycle + longint'(random_range(1, resp_latency_max));
          if (planned_status.exists(write.job.handle)) begin
            write.status = planned_status[write.job.handle];
            planned_status.delete(write.job.handle);
          end else if (random_percent(error_percent)) begin
            write.status = random_percent(50) ? TF_DMA_STATUS_REGION : TF_DMA_STATUS_BUS;
          end else begin
            write.status = TF_DMA_STATUS_OK;
          end
          open_writes.push_back(write);
        end
      end

      // responses, in write order
      if (wr_resp_valid) begin
        automatic write_t write = open_writes.pop_front();
        automatic int queue = int'(write.job.handle[6:4]);
        check(wr_resp_ready, "write response not taken");
        check(free_b_valid && free_b_handle == write.job.handle,
              $sformatf("response of handle %0h did not free it", write.job.handle));
        busy_handle[write.job.handle] = 1'b0;
        if (write.status == TF_DMA_STATUS_OK) begin
          check(!error_valid, "error reported for an OK response");
          if (!broken[queue]) begin
            check(done_valid && done_queue == 3'(queue),
                  $sformatf("OK response of queue %0d not reported done", queue));
            tail[queue] = (tail[queue] + 12'd1) & ring_mask(queue);
            completed[queue]++;
          end else begin
            check(!done_valid, $sformatf("done reported on the broken ring of queue %0d", queue));
          end
        end else begin
          check(!done_valid, "done reported for an error response");
          check(error_valid && error_queue == 3'(queue) &&
                    error_cause == ((write.status == TF_DMA_STATUS_REGION) ? TF_QERR_CPL_RING : TF_QERR_BUS),
                $sformatf("error response of queue %0d reported as %b queue %0d cause %0d", queue,
                          error_valid, error_queue, error_cause));
          broken_next[queue] = 1'b1;
          last_error_cycle[queue] = cycle;
          errors_seen[queue]++;
          if (wr_req_valid && !wr_req_ready && wr_req_queue == 3'(queue) && accepted.size() != 0) begin
            waits_at_error++;
            waiting_at_error[accepted[0].handle] = 1'b1;
          end
        end
      end else begin
        check(!free_b_valid && !done_valid && !error_valid, "free, done or error without a response");
      end

      // drops, only on a broken ring and in record order
      if (free_a_valid) begin
        if (accepted.size() == 0 || accepted[0].handle != free_a_handle) begin
          fail($sformatf("handle %0h dropped out of record order", free_a_handle));
        end else begin
          automatic job_t job = accepted.pop_front();
          automatic int queue = int'(job.handle[6:4]);
          check(broken[queue], $sformatf("record of handle %0h dropped on the healthy ring of queue %0d",
                                         job.handle, queue));
          busy_handle[job.handle] = 1'b0;
          dropped[queue]++;
          if (waiting_at_error[job.handle]) drops_after_wait++;
          waiting_at_error[job.handle] = 1'b0;
        end
      end

      // queue resets and pointer clears, as tf_qm_queue gives them
      for (int queue = 0; queue < 8; queue++) begin
        if (pointer_clear[queue]) begin
          slot[queue] = 12'd0;
          phase[queue] = 1'b1;
          tail[queue] = 12'd0;
        end
        if (reset_done[queue]) broken_next[queue] = 1'b0;
      end

      for (int queue = 0; queue < 8; queue++) broken[queue] = broken_next[queue];

      // DMA port, after the model has taken this cycle's handshakes
      wr_req_ready <= !req_hold && random_percent(req_ready_percent);
      wr_ready <= !data_hold && requested.size() != 0 && cycle >= requested[0].due;
      if (open_writes.size() != 0) begin
        wr_resp_valid  <= !resp_hold && cycle >= open_writes[0].due;
        wr_resp_status <= open_writes[0].status;
      end else begin
        wr_resp_valid <= 1'b0;
      end

      // job ports, each job the cycle after its table write
      bad_valid <= staged[PORT_BAD].size() != 0 && staged[PORT_BAD][0].table_cycle < cycle;
      if (staged[PORT_BAD].size() != 0) bad_handle <= staged[PORT_BAD][0].handle;
      end_valid <= staged[PORT_END].size() != 0 && staged[PORT_END][0].table_cycle < cycle;
      if (staged[PORT_END].size() != 0) begin
        end_handle <= staged[PORT_END][0].handle;
        end_status <= staged[PORT_END][0].status;
        end_half_iterations <= staged[PORT_END][0].half_iterations;
        end_cycles <= staged[PORT_END][0].cycles;
      end
      abort_valid <= staged[PORT_ABORT].size() != 0 && staged[PORT_ABORT][0].table_cycle < cycle;
      if (staged[PORT_ABORT].size() != 0) abort_handle <= staged[PORT_ABORT][0].handle;

      table_write_valid <= 1'b0;
      if (to_send.size() != 0 && staged[to_send[0].port].size() < 2) begin
        automatic job_t job = to_send.pop_front();
        job.table_cycle = cycle;
        table_write_valid  <= 1'b1;
        table_write_handle <= job.handle;
        table_write_data   <= {job.tag, job.index};
        staged[job.port].push_back(job);
      end
    end
  end

  // a job of the queue on a free entry, through the port given
  task automatic send(int queue, int port, int entry = -1);
    job_t job;
    if (entry < 0) begin
      do entry = int'(random_range(0, 15)); while (busy_handle[16*queue+entry]);
    end
    job.port = port;
    job.handle = 7'(16 * queue + entry);
    job.tag = $urandom;
    job.index = 12'($urandom);
    if (port == PORT_BAD) begin
      job.status = TF_STATUS_BAD_DESCRIPTOR;
      job.half_iterations = 5'd0;
      job.cycles = 32'd0;
    end else if (port == PORT_ABORT) begin
      job.status = TF_STATUS_ABORTED;
      job.half_iterations = 5'd0;
      job.cycles = 32'd0;
    end else begin
      job.status = 4'(random_range(0, 7));
      job.half_iterations = 5'($urandom);
      job.cycles = $urandom;
    end
    busy_handle[job.handle] = 1'b1;
    to_send.push_back(job);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_idle();
    while (to_send.size() != 0 || accepted.size() != 0 || requested.size() != 0 ||
           open_writes.size() != 0 || staged[0].size() != 0 || staged[1].size() != 0 ||
           staged[2].size() != 0)
      @(posedge clk);
    wait_cycles(5);
  endtask

  // A queue reset ends with reset_done once the queue has no job left, and
  // the enable that follows clears the ring pointers.
  task automatic reset_queue(int queue);
    while (queue_jobs(queue) != 0) @(posedge clk);
    reset_done <= 8'd1 << queue;
    @(posedge clk);
    reset_done <= 8'd0;
    wait_cycles(2);
    pointer_clear <= 8'd1 << queue;
    @(posedge clk);
    pointer_clear <= 8'd0;
    @(posedge clk);
  endtask

  initial begin
    int seed;
    int jobs;
    int queue;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 3000;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    for (int q = 0; q < 8; q++) begin
      cpl_base[35*q+:35] = {$urandom, 3'($urandom)};
      cpl_size[4*q+:4] = 4'(random_range(1, 4));
      slot[q] = 12'd0;
      phase[q] = 1'b1;
      tail[q] = 12'd0;
      broken[q] = 1'b0;
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    // The first write of queue 2 is refused while the second record waits in
    // stage 2 for its request to be taken. The second record must be dropped
    // without a write, and so must the third, which arrives later.
    queue = 2;
    resp_hold = 1'b1;
    send(queue, PORT_END, 0);
    planned_status[7'(16 * queue)] = TF_DMA_STATUS_REGION;
    while (written[queue] == 0) @(posedge clk);
    req_hold = 1'b1;
    send(queue, PORT_ABORT, 1);
    send(5, PORT_END, 0);
    while (!(wr_req_valid && wr_req_queue == 3'(queue))) @(posedge clk);
    wait_cycles(3);
    resp_hold = 1'b0;
    while (errors_seen[queue] == 0) @(posedge clk);
    wait_cycles(4);
    send(queue, PORT_BAD, 2);
    req_hold = 1'b0;
    wait_idle();
    check_eq("records of the broken ring waiting at the error response", waits_at_error, 1);
    check_eq("records of the broken ring dropped after waiting", drops_after_wait, 1);
    check_eq("records written to the broken ring", written[queue], 1);
    check_eq("records dropped on the broken ring", dropped[queue], 2);
    check_eq("records completed on queue 5", completed[5], 1);
    reset_queue(queue);

    // The same with the request of the second record already taken and its
    // beat held. That write was asked for before the error and still goes
    // out, but its OK response does not move CPL_TAIL.
    resp_hold = 1'b1;
    send(queue, PORT_END, 3);
    planned_status[7'(16 * queue + 3)] = TF_DMA_STATUS_BUS;
    while (written[queue] == 1 || open_writes.size() == 0) @(posedge clk);
    data_hold = 1'b1;
    send(queue, PORT_END, 4);
    while (written[queue] == 2) @(posedge clk);
    resp_hold = 1'b0;
    while (errors_seen[queue] == 1) @(posedge clk);
    wait_cycles(3);
    data_hold = 1'b0;
    wait_idle();
    check_eq("records written around the second error", written[queue], 3);
    check_eq("CPL_TAIL after the second error", tail[queue], 0);
    reset_queue(queue);

    // after the reset the ring starts again from slot 0
    send(queue, PORT_END, 5);
    planned_status[7'(16 * queue + 5)] = TF_DMA_STATUS_OK;
    wait_idle();
    check_eq("records completed on queue 2 after its reset", completed[queue], 1);

    // Random jobs, stalls and error responses. A queue whose ring broke gets
    // no new job and is reset once its jobs are gone.
    req_ready_percent = 60;
    resp_latency_max = 30;
    error_percent = 2;
    for (int n = 0; n < jobs; n++) begin
      int port;
      int pick;
      bit found;
      found = 1'b0;
      for (int attempt = 0; attempt < 8 && !found; attempt++) begin
        pick = int'(random_range(0, 7));
        found = !broken[pick] && queue_jobs(pick) < 12;
      end
      for (int q = 0; q < 8; q++) begin
        if (broken[q] && queue_jobs(q) == 0) reset_queue(q);
      end
      if (!found) begin
        n--;
        @(posedge clk);
        continue;
      end
      port = random_percent(70) ? PORT_END : (random_percent(50) ? PORT_BAD : PORT_ABORT);
      send(pick, port);
      if (random_percent(30)) wait_cycles(int'(random_range(1, 6)));
      while (to_send.size() > 4) @(posedge clk);
    end
    wait_idle();
    for (int q = 0; q < 8; q++) begin
      if (broken[q]) reset_queue(q);
    end

    for (int handle = 0; handle < 128; handle++) begin
      check(!busy_handle[handle], $sformatf("handle %0h never freed", handle));
    end
    $display("qm_cpl: %0d records waited in stage 2 at an error response, %0d of them dropped",
             waits_at_error, drops_after_wait);
    for (int q = 0; q < 8; q++) begin
      $display("qm_cpl: queue %0d wrote %0d records, completed %0d, dropped %0d, %0d error responses",
               q, written[q], completed[q], dropped[q], errors_seen[q]);
    end
    if (errors == 0) $display("PASS qm_cpl: %0d checks, seed %0d", checks, seed);
    else $display("FAIL qm_cpl: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
