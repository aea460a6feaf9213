// Formal harness of tf_qm_cpl with jobs of queues 0 and 1, entries 0 to 7.
// Requests, table writes, ring settings, the write ports and responses are
// free within their protocols.
module tf_qm_cpl_formal (
    input        clk,
    input        bad_offer,
    input  [3:0] bad_pick,
    input        end_offer,
    input  [3:0] end_pick,
    input  [3:0] end_status,
    input        abort_offer,
    input  [3:0] abort_pick,
    input        table_write_offer,
    input  [3:0] table_write_pick,
    input [43:0] table_write_data,
    input [69:0] base_in,
    input  [7:0] size_in,
    input  [1:0] clear_offer,
    input  [1:0] reset_done_in,
    input        wr_req_ready,
    input        wr_ready,
    input        resp_offer,
    input  [1:0] resp_status
);

  localparam HANDLES = 16;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // handle of pick p: queue p[3], entry p[2:0]
  function [6:0] handle_of;
    input [3:0] pick;
    begin
      handle_of = {2'b00, pick[3], 1'b0, pick[2:0]};
    end
  endfunction

  // ring settings, fixed from the first cycle, with rings of 1 to 8 slots
  reg [69:0] base_r;
  reg [ 7:0] size_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      base_r <= base_in;
      size_r <= {2'b00, size_in[5:4], 2'b00, size_in[1:0]};
    end
  end

  // handles owned by the completion writer, from request to free
  reg [HANDLES-1:0] owned;
  reg [        4:0] owned_count;
  wire [1:0] queue_busy = {|owned[15:8], |owned[7:0]};

  wire       bad_valid = rst_n && bad_offer && !owned[bad_pick];
  wire       end_valid = rst_n && end_offer && !owned[end_pick];
  wire       abort_valid = rst_n && abort_offer && !owned[abort_pick];
  wire       table_write_valid = table_write_offer && !owned[table_write_pick];
  // pointers are cleared only on an idle queue
  wire [7:0] pointer_clear = {6'd0, clear_offer & ~queue_busy};

  wire       bad_ready;
  wire       end_ready;
  wire       abort_ready;

  // write responses only for finished writes
  reg  [3:0] writes_open;
  wire       wr_resp_valid = resp_offer && writes_open != 4'd0;

  wire         wr_req_valid;
  wire [  2:0] wr_req_queue;
  wire         wr_req_region;
  wire [ 39:0] wr_req_addr;
  wire [ 11:0] wr_req_beats;
  wire         wr_valid;
  wire [255:0] wr_data;
  wire [ 31:0] wr_strb;
  wire         wr_last;
  wire         wr_resp_ready;
  wire [ 95:0] cpl_tail;
  wire         free_a_valid;
  wire [  6:0] free_a_handle;
  wire         free_b_valid;
  wire [  6:0] free_b_handle;
  wire         done_valid;
  wire [  2:0] done_queue;
  wire         error_valid;
  wire [  2:0] error_queue;
  wire [  1:0] error_cause;

  tf_qm_cpl dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .bad_valid          (bad_valid),
      .bad_ready          (bad_ready),
      .bad_handle         (handle_of(bad_pick)),
      .end_valid          (end_valid),
      .end_ready          (end_ready),
      .end_handle         (handle_of(end_pick)),
      .end_status         (end_status),
      .end_half_iterations(5'd0),
      .end_cycles         (32'd0),
      .abort_valid        (abort_valid),
      .abort_ready        (abort_ready),
      .abort_handle       (handle_of(abort_pick)),
      .table_write_valid  (table_write_valid),
      .table_write_handle (handle_of(table_write_pick)),
      .table_write_data   (table_write_data),
      .qm_cpl_base        ({210'd0, base_r}),
      .qm_cpl_size        ({24'd0, size_r}),
      .qm_pointer_clear   (pointer_clear),
      .qm_queue_reset_done({6'd0, reset_done_in}),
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
      .dma_wr_resp_status (resp_status),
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

  // accepted request, at most one per cycle
  wire       take = (bad_valid && bad_ready) || (end_valid && end_ready) ||
      (abort_valid && abort_ready);
  wire [3:0] take_pick = bad_valid ? bad_pick : end_valid ? end_pick : abort_pick;
  wire [3:0] free_a_pick = {free_a_handle[4], free_a_handle[2:0]};
  wire [3:0] free_b_pick = {free_b_handle[4], free_b_handle[2:0]};

  // A write is issued once both its request and its data beat are taken.
  // The response model answers writes in issue order, so the queue of each
  // open write is kept in issue order.
  reg        req_done;
  reg        data_done;
  reg  [2:0] req_queue_held;
  wire       req_take = wr_req_valid && wr_req_ready;
  wire       data_take = wr_valid && wr_ready;
  wire       write_issued = (req_done || req_take) && (data_done || data_take);
  wire [2:0] write_queue = req_done ? req_queue_held : wr_req_queue;
  reg  [7:0] open_queue;  // queue bit of each open write, oldest at bit 0
  wire       resp_take = wr_resp_valid;
  wire       resp_queue = open_queue[0];
  wire       resp_ok = resp_status == 2'd0;

  // ring state expected per queue
  reg [11:0] next_slot[0:1];
  reg [11:0] acked[0:1];
  reg [ 1:0] broken;
  integer queue;
  integer index;

  function [11:0] ring_mask;
    input [3:0] size;
    begin
      ring_mask = (size >= 4'd12) ? 12'hFFF : ((12'd1 << size) - 12'd1);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      owned <= {HANDLES{1'b0}};
      owned_count <= 5'd0;
      writes_open <= 4'd0;
      req_done <= 1'b0;
      data_done <= 1'b0;
      req_queue_held <= 3'd0;
      open_queue <= 8'd0;
      broken <= 2'b00;
      for (queue = 0; queue < 2; queue = queue + 1) begin
        next_slot[queue] <= 12'd0;
        acked[queue] <= 12'd0;
      end
    end else begin
      for (index = 0; index < HANDLES; index = index + 1) begin
        if (take && take_pick == index[3:0]) owned[index] <= 1'b1;
        if ((free_a_valid && free_a_pick == index[3:0]) ||
            (free_b_valid && free_b_pick == index[3:0])) begin
          owned[index] <= 1'b0;
        end
      end
      owned_count <= owned_count + {4'd0, take} - {4'd0, free_a_valid} - {4'd0, free_b_valid};

      if (write_issued) begin
        req_done <= 1'b0;
        data_done <= 1'b0;
      end else begin
        if (req_take) begin
          req_done <= 1'b1;
          req_queue_held <= wr_req_queue;
        end
        if (data_take) data_done <= 1'b1;
      end
      writes_open <= writes_open + {3'd0, write_issued} - {3'd0, resp_take};
      open_queue <= resp_take ? {1'b0, open_queue[7:1]} : open_queue;
      if (write_issued) begin
        open_queue[writes_open - {3'd0, resp_take}] <= write_queue[0];
      end

      for (queue = 0; queue < 2; queue = queue + 1) begin
        if (pointer_clear[queue]) begin
          next_slot[queue] <= 12'd0;
          acked[queue] <= 12'd0;
        end else begin
          if (req_take && wr_req_queue == queue[2:0]) begin
            next_slot[queue] <= (next_slot[queue] + 12'd1) & ring_mask(size_r[4*queue+:4]);
          end
          if (resp_take && resp_ok && !broken[queue] && resp_queue == queue[0]) begin
            acked[queue] <= (acked[queue] + 12'd1) & ring_mask(size_r[4*queue+:4]);
          end
        end
        if (reset_done_in[queue]) begin
          broken[queue] <= 1'b0;
        end else if (resp_take && !resp_ok && resp_queue == queue[0]) begin
          broken[queue] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // a handle is freed once, and only while the writer owns it
      if (free_a_valid) assert (owned[free_a_pick] && free_a_handle == handle_of(free_a_pick));
      if (free_b_valid) assert (owned[free_b_pick] && free_b_handle == handle_of(free_b_pick));
      assert (!(free_a_valid && free_b_valid && free_a_pick == free_b_pick));

      // nothing lost: every owned handle is in the request FIFO, a stage or
      // the outstanding FIFO
      assert (owned_count == {3'd0, dut.u_request_fifo.count} + {4'd0, dut.qm_s1_valid} +
              {4'd0, dut.qm_s2_valid} + {1'b0, dut.u_outstanding_fifo.count});

      // completions of a queue go to consecutive ring slots, and none is
      // asked for once its ring is broken
      if (wr_req_valid) begin
        assert (wr_req_queue[2:1] == 2'b00);
        assert (!broken[wr_req_queue[0]]);
        assert (wr_req_addr == {base_r[35*wr_req_queue[0]+:35] +
                {23'd0, next_slot[wr_req_queue[0]]}, 5'd0});
      end

      // the response goes to the queue of the oldest open write, and the
      // tail covers exactly the slots written and answered OK
      if (resp_take) begin
        assert (free_b_valid && free_b_handle[4] == resp_queue);
      end
      assert (cpl_tail[11:0] == acked[0]);
      assert (cpl_tail[23:12] == acked[1]);
    end
  end

  // Invariants that make the rules inductive: the FIFO pointers agree with
  // their counts, every place in the writer holds a distinct owned handle,
  // and the harness's view of the write in stage 2, the open writes and the
  // ring pointers matches the writer's.
  localparam PLACES = 12;

  reg [PLACES-1:0] place_valid;
  reg [       6:0] place_handle[0:PLACES-1];
  reg [       4:0] place_count;
  reg [       4:0] owned_total;
  integer place;
  integer other;

  always @(*) begin
    place_valid[0] = dut.u_request_fifo.entry_count >= 2'd1;
    place_handle[0] = dut.u_request_fifo.fifo_entry[dut.u_request_fifo.read_pointer][6:0];
    place_valid[1] = dut.u_request_fifo.entry_count >= 2'd2;
    place_handle[1] = dut.u_request_fifo.fifo_entry[!dut.u_request_fifo.read_pointer][6:0];
    place_valid[2] = dut.qm_s1_valid;
    place_handle[2] = dut.qm_s1_request[6:0];
    place_valid[3] = dut.qm_s2_valid;
    place_handle[3] = dut.qm_s2_handle;
    for (place = 0; place < 8; place = place + 1) begin
      place_valid[4+place] = dut.u_outstanding_fifo.entry_count > place[3:0];
      place_handle[4+place] =
          dut.u_outstanding_fifo.fifo_entry[dut.u_outstanding_fifo.read_pointer + place[2:0]];
    end
    place_count = 5'd0;
    for (place = 0; place < PLACES; place = place + 1) begin
      place_count = place_count + {4'd0, place_valid[place]};
    end
    owned_total = 5'd0;
    for (place = 0; place < HANDLES; place = place + 1) begin
      owned_total = owned_total + {4'd0, owned[place]};
    end
  end

  wire       s2_queue = dut.qm_s2_handle[4];
  wire       s2_request_open = dut.qm_s2_valid && !dut.qm_s2_req_done;

  always @(posedge clk) begin
    if (rst_n) begin
      assert (dut.u_request_fifo.entry_count <= 2'd2);
      assert (dut.u_request_fifo.fifo_valid == (dut.u_request_fifo.entry_count != 2'd0));
      assert (dut.u_request_fifo.fifo_full == (dut.u_request_fifo.entry_count == 2'd2));
      assert (dut.u_request_fifo.write_pointer ==
              dut.u_request_fifo.read_pointer + dut.u_request_fifo.entry_count[0]);
      assert (dut.u_outstanding_fifo.entry_count <= 4'd8);
      assert (dut.u_outstanding_fifo.fifo_valid == (dut.u_outstanding_fifo.entry_count != 4'd0));
      assert (dut.u_outstanding_fifo.fifo_full == (dut.u_outstanding_fifo.entry_count == 4'd8));
      assert (dut.u_outstanding_fifo.write_pointer ==
              dut.u_outstanding_fifo.read_pointer + dut.u_outstanding_fifo.entry_count[2:0]);

      assert (owned_total == owned_count && place_count == owned_count);
      for (place = 0; place < PLACES; place = place + 1) begin
        if (place_valid[place]) begin
          assert (place_handle[place][6:5] == 2'd0 && !place_handle[place][3]);
          assert (owned[{place_handle[place][4], place_handle[place][2:0]}]);
          for (other = place + 1; other < PLACES; other = other + 1) begin
            if (place_valid[other]) assert (place_handle[place] != place_handle[other]);
          end
        end
      end

      assert (writes_open == dut.u_outstanding_fifo.entry_count);
      for (place = 0; place < 8; place = place + 1) begin
        if (place_valid[4+place]) assert (open_queue[place] == place_handle[4+place][4]);
      end
      assert (req_done == (dut.qm_s2_valid && dut.qm_s2_req_done));
      assert (!data_done);
      if (req_done) assert (req_queue_held == {2'd0, s2_queue} && dut.u_outstanding_fifo.entry_count != 4'd8);
      assert (broken == dut.qm_broken[1:0]);

      for (place = 0; place < 2; place = place + 1) begin
        assert ((next_slot[place] & ~ring_mask(size_r[4*place+:4])) == 12'd0);
        assert ((acked[place] & ~ring_mask(size_r[4*place+:4])) == 12'd0);
        assert (dut.qm_issue[place] == next_slot[place]);
      end
      // a record whose ring broke before its request was taken is freed
      // without a write
      if (s2_request_open && broken[s2_queue]) begin
        assert (free_a_valid && free_a_handle == dut.qm_s2_handle && !wr_req_valid);
      end
      if (s2_request_open) begin
        assert (dut.qm_s2_addr == {base_r[35*s2_queue+:35] + {23'd0, next_slot[s2_queue]}, 5'd0});
      end
    end
  end

endmodule
