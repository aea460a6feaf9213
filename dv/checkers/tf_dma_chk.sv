// AXI, region and handshake rules and internal invariants of tf_dma
module tf_dma_chk #(
    parameter CLIENTS = 9
) (
    input clk,
    input rst_n,

    input         m_axi_awvalid,
    input         m_axi_awready,
    input [  3:0] m_axi_awid,
    input [ 39:0] m_axi_awaddr,
    input [  7:0] m_axi_awlen,
    input [  2:0] m_axi_awsize,
    input [  1:0] m_axi_awburst,
    input         m_axi_awlock,
    input [  3:0] m_axi_awcache,
    input [  2:0] m_axi_awprot,
    input [  2:0] m_axi_awuser,
    input         m_axi_wvalid,
    input         m_axi_wready,
    input [255:0] m_axi_wdata,
    input [ 31:0] m_axi_wstrb,
    input         m_axi_wlast,
    input         m_axi_bvalid,
    input         m_axi_bready,
    input         m_axi_arvalid,
    input         m_axi_arready,
    input [  3:0] m_axi_arid,
    input [ 39:0] m_axi_araddr,
    input [  7:0] m_axi_arlen,
    input [  2:0] m_axi_arsize,
    input [  1:0] m_axi_arburst,
    input         m_axi_arlock,
    input [  3:0] m_axi_arcache,
    input [  2:0] m_axi_arprot,
    input [  2:0] m_axi_aruser,
    input         m_axi_rvalid,
    input         m_axi_rready,
    input         m_axi_rlast,

    input [    CLIENTS-1:0] rd_req_valid,
    input [    CLIENTS-1:0] rd_req_ready,
    input [  CLIENTS*3-1:0] rd_req_queue,
    input [    CLIENTS-1:0] rd_req_region,
    input [ CLIENTS*40-1:0] rd_req_addr,
    input [ CLIENTS*12-1:0] rd_req_beats,
    input [    CLIENTS-1:0] rd_valid,
    input [    CLIENTS-1:0] rd_ready,
    input [CLIENTS*256-1:0] rd_data,
    input [    CLIENTS-1:0] rd_last,
    input [  CLIENTS*2-1:0] rd_status,
    input [    CLIENTS-1:0] wr_req_valid,
    input [    CLIENTS-1:0] wr_req_ready,
    input [  CLIENTS*3-1:0] wr_req_queue,
    input [    CLIENTS-1:0] wr_req_region,
    input [ CLIENTS*40-1:0] wr_req_addr,
    input [ CLIENTS*12-1:0] wr_req_beats,
    input [    CLIENTS-1:0] wr_valid,
    input [    CLIENTS-1:0] wr_ready,
    input [    CLIENTS-1:0] wr_last,
    input [    CLIENTS-1:0] wr_resp_valid,
    input [    CLIENTS-1:0] wr_resp_ready,
    input [  CLIENTS*2-1:0] wr_resp_status,

    input [8*40-1:0] qm_window_base,
    input [8*40-1:0] qm_window_limit,
    input [8*40-1:0] qm_harq_base,
    input [8*40-1:0] qm_harq_limit
);

  // region rule, in bytes
  typedef struct {
    bit [2:0] queue;
    bit       region;
    longint   addr;
    longint   beats;
    bit       accepted;
  } request_t;

  function automatic bit region_holds(input bit [2:0] queue, input bit region, input longint addr,
                                      input longint beats);
    longint base;
    longint limit;
    base  = region ? longint'(qm_harq_base[40*queue+:40]) : longint'(qm_window_base[40*queue+:40]);
    limit = region ? longint'(qm_harq_limit[40*queue+:40]) : longint'(qm_window_limit[40*queue+:40]);
    return beats > 0 && base <= addr && addr + 32 * beats <= limit;
  endfunction

  // a request that starts inside its queue's window and ends past the limit
  function automatic bit crosses_limit(logic [2:0] queue, logic region, logic [39:0] address,
                                       logic [11:0] beats);
    logic [40:0] base = {1'b0, qm_window_base[40*queue+:40]};
    logic [40:0] limit = {1'b0, qm_window_limit[40*queue+:40]};
    logic [40:0] last = {1'b0, address} + {24'd0, beats, 5'd0};
    return region == 1'b0 && base <= {1'b0, address} && {1'b0, address} < limit && last > limit;
  endfunction

  logic window_crossed;

  always_comb begin
    window_crossed = 1'b0;
    for (int client = 0; client < CLIENTS; client++) begin
      if (rd_req_valid[client] && rd_req_ready[client] &&
          crosses_limit(rd_req_queue[3*client+:3], rd_req_region[client],
                        rd_req_addr[40*client+:40], rd_req_beats[12*client+:12]))
        window_crossed = 1'b1;
      if (wr_req_valid[client] && wr_req_ready[client] &&
          crosses_limit(wr_req_queue[3*client+:3], wr_req_region[client],
                        wr_req_addr[40*client+:40], wr_req_beats[12*client+:12]))
        window_crossed = 1'b1;
    end
  end

  c_window_limit_crossed :
  cover property (@(posedge clk) disable iff (!rst_n) window_crossed);


  // nothing is offered or taken in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> (rd_req_ready == '0 && wr_req_ready == '0 &&
      wr_ready == '0 && rd_valid == '0 && wr_resp_valid == '0 && !m_axi_arvalid &&
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready))
  else $error("tf_dma handshake active in reset");

  // RREADY and BREADY stay high from the cycle after reset
  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_rready)
  else $error("tf_dma RREADY low after reset");

  a_bready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_bready)
  else $error("tf_dma BREADY low after reset");

  // AXI payloads hold while waiting
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (m_axi_arvalid && !m_axi_arready) |=>
      (m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_aruser}
  )))
  else $error("tf_dma AR changed while waiting");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (m_axi_awvalid && !m_axi_awready) |=>
      (m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awuser}
  )))
  else $error("tf_dma AW changed while waiting");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (m_axi_wvalid && !m_axi_wready) |=>
      (m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  )))
  else $error("tf_dma W changed while waiting");

  // burst shape
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> (m_axi_arlen <= 8'd15 &&
      m_axi_arsize == 3'd5 && m_axi_arburst == 2'd1 && !m_axi_arlock && m_axi_arcache == 4'b0011 &&
      m_axi_arprot == 3'd0 && 32'(m_axi_arid) < CLIENTS && m_axi_araddr[4:0] == 5'd0 &&
      {1'b0, m_axi_araddr[11:5]} + {1'b0, m_axi_arlen[6:0]} < 8'd128))
  else
    $error(
        "tf_dma AR burst of %0d beats at %h breaks the burst rules", m_axi_arlen + 1, m_axi_araddr
    );

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> (m_axi_awlen <= 8'd15 &&
      m_axi_awsize == 3'd5 && m_axi_awburst == 2'd1 && !m_axi_awlock && m_axi_awcache == 4'b0011 &&
      m_axi_awprot == 3'd0 && 32'(m_axi_awid) < CLIENTS && m_axi_awaddr[4:0] == 5'd0 &&
      {1'b0, m_axi_awaddr[11:5]} + {1'b0, m_axi_awlen[6:0]} < 8'd128))
  else
    $error(
        "tf_dma AW burst of %0d beats at %h breaks the burst rules", m_axi_awlen + 1, m_axi_awaddr
    );

  // outstanding bursts and W against AW
  int read_outstanding;
  int write_outstanding;
  int w_beats_owed;
  int w_beat;
  int aw_lengths[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_outstanding  <= 0;
      write_outstanding <= 0;
    end else begin
      read_outstanding <= read_outstanding + int'(m_axi_arvalid && m_axi_arready) -
          int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      write_outstanding <= write_outstanding + int'(m_axi_awvalid && m_axi_awready) -
          int'(m_axi_bvalid && m_axi_bready);
    end
  end

  a_read_limit :
  assert property (@(posedge clk) disable iff (!rst_n) read_outstanding <= 16)
  else $error("tf_dma %0d read bursts outstanding", read_outstanding);

  a_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n) write_outstanding <= 8)
  else $error("tf_dma %0d write bursts outstanding", write_outstanding);

  // WLAST on the last beat of the oldest addressed burst, and never W first
  bit w_error_early;
  bit w_error_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lengths.delete();
      w_beat = 0;
      w_error_early = 0;
      w_error_last = 0;
    end else begin
      w_error_early = 0;
      w_error_last  = 0;
      if (m_axi_awvalid && m_axi_awready) aw_lengths.push_back(int'(m_axi_awlen) + 1);
      if (m_axi_wvalid && m_axi_wready) begin
        if (aw_lengths.size() == 0) begin
          w_error_early = 1;
        end else begin
          if (m_axi_wlast != (w_beat == aw_lengths[0] - 1)) w_error_last = 1;
          if (w_beat == aw_lengths[0] - 1) begin
            void'(aw_lengths.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) !w_error_early)
  else $error("tf_dma W beat before its AW");

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) !w_error_last)
  else $error("tf_dma WLAST on the wrong beat");

  // clients
  genvar client;
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_client
      int write_beats[$];
      int write_beat;
      bit wrong_last;
      int reads_open;

      a_rd_stable :
      assert property (@(posedge clk) disable iff (!rst_n) (rd_valid[client] && !rd_ready[client]) |=>
          (rd_valid[client] && $stable(
          {rd_data[256*client+:256], rd_last[client], rd_status[2*client+:2]}
      )))
      else $error("tf_dma client %0d read beat changed while waiting", client);

      a_wr_resp_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          (wr_resp_valid[client] && !wr_resp_ready[client]) |=>
          (wr_resp_valid[client] && $stable(
          wr_resp_status[2*client+:2]
      )))
      else $error("tf_dma client %0d write answer changed while waiting", client);

      a_rd_status :
      assert property (@(posedge clk) disable iff (!rst_n) rd_valid[client] |->
          (rd_status[2*client+:2] != 2'd3 && (rd_status[2*client+:2] != 2'd1 || rd_last[client])))
      else $error("tf_dma client %0d read status %0d", client, rd_status[2*client+:2]);

      a_wr_status :
      assert property (@(posedge clk) disable iff (!rst_n) wr_resp_valid[client] |->
          wr_resp_status[2*client+:2] != 2'd3)
      else $error("tf_dma client %0d write status 3", client);

      // what the clients promise
      a_rd_request_form :
      assert property (@(posedge clk) disable iff (!rst_n) (rd_req_valid[client] && rd_req_ready[client]) |->
          (rd_req_beats[12*client+:12] != 12'd0 && rd_req_addr[40*client+:5] == 5'd0))
      else $error("tf_dma client %0d read request of 0 beats or unaligned", client);

      a_wr_request_form :
      assert property (@(posedge clk) disable iff (!rst_n) (wr_req_valid[client] && wr_req_ready[client]) |->
          (wr_req_beats[12*client+:12] != 12'd0 && wr_req_addr[40*client+:5] == 5'd0))
      else $error("tf_dma client %0d write request of 0 beats or unaligned", client);

      // reads accepted and not yet closed by their last beat
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reads_open <= 0;
        end else begin
          reads_open <= reads_open + int'(rd_req_valid[client] && rd_req_ready[client]) -
              int'(rd_valid[client] && rd_ready[client] && rd_last[client]);
        end
      end

      a_rd_requested :
      assert property (@(posedge clk) disable iff (!rst_n) rd_valid[client] |-> reads_open > 0)
      else $error("tf_dma client %0d read beat with no read request open", client);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_beats.delete();
          write_beat = 0;
          wrong_last = 0;
        end else begin
          wrong_last = 0;
          if (wr_req_valid[client] && wr_req_ready[client])
            write_beats.push_back(int'(wr_req_beats[12*client+:12]));
          if (wr_valid[client] && wr_ready[client] && write_beats.size() != 0) begin
            if (wr_last[client] != (write_beat == write_beats[0] - 1)) wrong_last = 1;
            if (write_beat == write_beats[0] - 1) begin
              void'(write_beats.pop_front());
              write_beat = 0;
            end else begin
              write_beat++;
            end
          end
        end
      end

      a_wr_last :
      assert property (@(posedge clk) disable iff (!rst_n) !wrong_last)
      else $error("tf_dma client %0d wr_last does not match the request length", client);

      // Requests are judged by the region rule when they are taken. A burst
      // belongs to the oldest accepted request with beats left, because a
      // client has an ID of its own and refused requests issue nothing.
      request_t read_owed[$];
      request_t read_answers[$];
      request_t write_owed[$];
      request_t write_answers[$];
      bit ar_inside;
      bit aw_inside;
      bit rd_answer_right;
      bit wr_answer_right;

      function automatic request_t taken(input bit [2:0] queue, input bit region, input longint addr,
                                         input longint beats);
        request_t request;
        request.queue = queue;
        request.region = region;
        request.addr = addr;
        request.beats = beats;
        request.accepted = region_holds(queue, region, addr, beats);
        return request;
      endfunction

      always_comb begin
        ar_inside = read_owed.size() != 0 && longint'(m_axi_araddr) == read_owed[0].addr &&
            m_axi_aruser == read_owed[0].queue && longint'(m_axi_arlen) < read_owed[0].beats &&
            region_holds(read_owed[0].queue, read_owed[0].region, longint'(m_axi_araddr),
                         longint'(m_axi_arlen) + 1);
        aw_inside = write_owed.size() != 0 && longint'(m_axi_awaddr) == write_owed[0].addr &&
            m_axi_awuser == write_owed[0].queue && longint'(m_axi_awlen) < write_owed[0].beats &&
            region_holds(write_owed[0].queue, write_owed[0].region, longint'(m_axi_awaddr),
                         longint'(m_axi_awlen) + 1);
        rd_answer_right = read_answers.size() != 0 &&
            ((rd_status[2*client+:2] == 2'd1) == !read_answers[0].accepted) &&
            (read_answers[0].accepted || rd_last[client]);
        wr_answer_right = write_answers.size() != 0 &&
            ((wr_resp_status[2*client+:2] == 2'd1) == !write_answers[0].accepted);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_owed.delete();
          read_answers.delete();
          write_owed.delete();
          write_answers.delete();
        end else begin
          if (m_axi_arvalid && m_axi_arready && 32'(m_axi_arid) == client && read_owed.size() != 0) begin
            read_owed[0].addr  += 32 * (longint'(m_axi_arlen) + 1);
            read_owed[0].beats -= longint'(m_axi_arlen) + 1;
            if (read_owed[0].beats <= 0) void'(read_owed.pop_front());
          end

          if (m_axi_awvalid && m_axi_awready && 32'(m_axi_awid) == client && write_owed.size() != 0) begin
            write_owed[0].addr  += 32 * (longint'(m_axi_awlen) + 1);
            write_owed[0].beats -= longint'(m_axi_awlen) + 1;
            if (write_owed[0].beats <= 0) void'(write_owed.pop_front());
          end

          if (rd_valid[client] && rd_ready[client] && rd_last[client] && read_answers.size() != 0)
            void'(read_answers.pop_front());
          if (wr_resp_valid[client] && wr_resp_ready[client] && write_answers.size() != 0)
            void'(write_answers.pop_front());

          if (rd_req_valid[client] && rd_req_ready[client]) begin
            read_answers.push_back(taken(
                rd_req_queue[3*client+:3], rd_req_region[client], longint'(rd_req_addr[40*client+:40]),
                longint'(rd_req_beats[12*client+:12])
            ));
            if (read_answers[$].accepted) read_owed.push_back(read_answers[$]);
          end

          if (wr_req_valid[client] && wr_req_ready[client]) begin
            write_answers.push_back(taken(
                wr_req_queue[3*client+:3], wr_req_region[client], longint'(wr_req_addr[40*client+:40]),
                longint'(wr_req_beats[12*client+:12])
            ));
            if (write_answers[$].accepted) write_owed.push_back(write_answers[$]);
          end
        end
      end

      // every burst lies inside the region of its request's queue
      a_ar_region :
      assert property (@(posedge clk) disable iff (!rst_n)
          (m_axi_arvalid && m_axi_arready && 32'(m_axi_arid) == client) |-> ar_inside)
      else $error("tf_dma client %0d AR burst of %0d beats at %h outside its request or region",
                  client, m_axi_arlen + 1, m_axi_araddr);

      a_aw_region :
      assert property (@(posedge clk) disable iff (!rst_n)
          (m_axi_awvalid && m_axi_awready && 32'(m_axi_awid) == client) |-> aw_inside)
      else $error("tf_dma client %0d AW burst of %0d beats at %h outside its request or region",
                  client, m_axi_awlen + 1, m_axi_awaddr);

      // a refused request is answered REGION, an accepted one never
      a_rd_region_answer :
      assert property (@(posedge clk) disable iff (!rst_n) (rd_valid[client] && rd_ready[client]) |->
          rd_answer_right)
      else $error("tf_dma client %0d read answer status %0d against the region rule", client,
                  rd_status[2*client+:2]);

      a_wr_region_answer :
      assert property (@(posedge clk) disable iff (!rst_n)
          (wr_resp_valid[client] && wr_resp_ready[client]) |-> wr_answer_right)
      else $error("tf_dma client %0d write answer status %0d against the region rule", client,
                  wr_resp_status[2*client+:2]);
    end
  endgenerate

endmodule

// read buffer accounting
module tf_dma_rbuf_chk #(
    parameter DEPTH = 32,
    parameter COUNT_WIDTH = 6
) (
    input                   clk,
    input                   rst_n,
    input [COUNT_WIDTH-1:0] buffer_free,
    input [COUNT_WIDTH-1:0] filled,
    input                   reserve,
    input [            4:0] reserve_length,
    input                   beat_write,
    input                   order_push,
    input                   order_ready
);

  a_space :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(buffer_free) + 32'(filled) <= DEPTH)
  else $error("tf_dma_rbuf %0d free and %0d filled of %0d", buffer_free, filled, DEPTH);

  a_reserve_fits :
  assert property (@(posedge clk) disable iff (!rst_n) reserve |-> 32'(reserve_length) <= 32'(buffer_free))
  else $error("tf_dma_rbuf reserved %0d with %0d free", reserve_length, buffer_free);

  a_write_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) beat_write |-> 32'(buffer_free) + 32'(filled) < DEPTH)
  else $error("tf_dma_rbuf R beat without reserved space");

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_ready)
  else $error("tf_dma_rbuf request order FIFO overflow");

endmodule

// write buffer accounting
module tf_dma_wbuf_chk #(
    parameter DEPTH = 32,
    parameter COUNT_WIDTH = 6
) (
    input                   clk,
    input                   rst_n,
    input [COUNT_WIDTH-1:0] held,
    input [COUNT_WIDTH-1:0] unclaimed,
    input                   claim,
    input [            4:0] claim_length,
    input                   beat_read,
    input                   order_push,
    input                   data_order_ready,
    input                   answer_order_ready,
    input                   burst_ready,
    input                   burst_valid,
    input                   b_valid,
    input                   done_push,
    input                   done_ready
);

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held) <= DEPTH && unclaimed <= held)
  else $error("tf_dma_wbuf %0d held and %0d unclaimed of %0d", held, unclaimed, DEPTH);

  a_claim_buffered :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> 32'(claim_length) <= 32'(unclaimed))
  else $error("tf_dma_wbuf burst of %0d claimed with %0d buffered", claim_length, unclaimed);

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) beat_read |-> held != '0)
  else $error("tf_dma_wbuf W beat read from an empty buffer");

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> (data_order_ready && answer_order_ready))
  else $error("tf_dma_wbuf request order FIFO overflow");

  a_burst_room :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> burst_ready)
  else $error("tf_dma_wbuf burst FIFO overflow");

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> burst_valid)
  else $error("tf_dma_wbuf B response without a burst");

  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> done_ready)
  else $error("tf_dma_wbuf done FIFO overflow");

endmodule

// engine counters
module tf_dma_engine_chk #(
    parameter LIMIT = 16,
    parameter WIDTH = 5
) (
    input             clk,
    input             rst_n,
    input [WIDTH-1:0] outstanding,
    input             fifo_push,
    input             fifo_ready
);

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(outstanding) <= LIMIT)
  else $error("tf_dma engine %0d bursts outstanding, limit %0d", outstanding, LIMIT);

  a_checked_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_ready)
  else $error("tf_dma engine FIFO overflow");

endmodule

// every burst stays inside 16 beats and its 4 KB page
module tf_dma_split_chk (
    input        clk,
    input        rst_n,
    input        burst_valid,
    input [34:0] burst_addr,
    input [ 4:0] burst_length
);

  a_burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n) burst_valid |-> (burst_length != 5'd0 &&
      burst_length <= 5'd16 && {1'b0, burst_addr[6:0]} + {3'd0, burst_length} <= 8'd128))
  else $error("tf_dma_split burst of %0d beats at beat %h", burst_length, burst_addr);

endmodule

bind tf_dma tf_dma_chk #(
    .CLIENTS(CLIENTS)
) u_tf_dma_chk (.*);

bind tf_dma_rbuf tf_dma_rbuf_chk #(
    .DEPTH      (DEPTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_tf_dma_rbuf_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .buffer_free   (buffer_free),
    .filled        (rbuf_filled),
    .reserve       (reserve),
    .reserve_length(reserve_length),
    .beat_write    (beat_write),
    .order_push    (order_push),
    .order_ready   (u_order.in_ready)
);

bind tf_dma_wbuf tf_dma_wbuf_chk #(
    .DEPTH      (DEPTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_tf_dma_wbuf_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .held              (wbuf_held),
    .unclaimed         (buffer_unclaimed),
    .claim             (claim),
    .claim_length      (claim_length),
    .beat_read         (beat_read),
    .order_push        (order_push),
    .data_order_ready  (u_data_order.in_ready),
    .answer_order_ready(u_answer_order.in_ready),
    .burst_ready       (u_burst.in_ready),
    .burst_valid       (u_burst.out_valid),
    .b_valid           (b_valid),
    .done_push         (wbuf_request_done),
    .done_ready        (u_done.in_ready)
);

bind tf_dma_split tf_dma_split_chk u_tf_dma_split_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .burst_valid (burst_valid),
    .burst_addr  (burst_addr),
    .burst_length(burst_length)
);

bind tf_dma_read tf_dma_engine_chk #(
    .LIMIT(16),
    .WIDTH(OUTSTANDING_WIDTH)
) u_tf_dma_engine_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .outstanding(read_outstanding),
    .fifo_push  (read_issue),
    .fifo_ready (read_ar_ready)
);

bind tf_dma_write tf_dma_engine_chk #(
    .LIMIT(8),
    .WIDTH(OUTSTANDING_WIDTH)
) u_tf_dma_engine_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .outstanding(write_outstanding),
    .fifo_push  (write_beat_valid_s1),
    .fifo_ready (u_w.in_ready)
);

// load path first, the others round robin
module tf_dma_arb_chk #(
    parameter REQUESTERS = 8,
    parameter PRIORITY_INDEX = 1
) (
    input                  clk,
    input                  rst_n,
    input [REQUESTERS-1:0] request,
    input                  advance,
    input [REQUESTERS-1:0] grant,
    input                  grant_valid
);

  a_grant_form :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> ($onehot(
      grant
  ) && (grant & ~request) == '0))
  else $error("tf_dma_arb grant %b for requests %b", grant, request);

  a_priority :
  assert property (@(posedge clk) disable iff (!rst_n) request[PRIORITY_INDEX] |-> grant[PRIORITY_INDEX])
  else $error("tf_dma_arb load path waiting while %b is granted", grant);

  // A requester that keeps asking is passed over by at most every other
  // round-robin requester once.
  genvar index;
  generate
    for (index = 0; index < REQUESTERS; index = index + 1) begin : g_fair
      if (index != PRIORITY_INDEX) begin : g_other
        int passed;
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) passed <= 0;
          else if (!request[index] || (advance && grant[index])) passed <= 0;
          else if (advance && grant_valid && !grant[PRIORITY_INDEX]) passed <= passed + 1;
        end

        a_fair :
        assert property (@(posedge clk) disable iff (!rst_n) passed <= REQUESTERS - 2)
        else $error("tf_dma_arb requester %0d passed over %0d times", index, passed);
      end
    end
  endgenerate

endmodule

bind tf_dma_arb tf_dma_arb_chk #(
    .REQUESTERS    (REQUESTERS),
    .PRIORITY_INDEX(PRIORITY_INDEX)
) u_tf_dma_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (request),
    .advance    (advance),
    .grant      (grant),
    .grant_valid(grant_valid)
);
