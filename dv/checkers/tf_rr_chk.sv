// Handshakes, buffer ownership and write accounting of tf_rr
module tf_rr_chk (
    input         clk,
    input         rst_n,
    input         rr_rd_req_valid,
    input         dma_rd_req_ready,
    input [ 39:0] rr_rd_req_addr,
    input [ 11:0] rr_rd_req_beats,
    input         rr_rd_req_region,
    input         rr_wr_req_valid,
    input         dma_wr_req_ready,
    input [ 39:0] rr_wr_req_addr,
    input [ 11:0] rr_wr_req_beats,
    input         rr_wr_valid,
    input         dma_wr_ready,
    input [255:0] rr_wr_data,
    input [ 31:0] rr_wr_strb,
    input         rr_wr_last,
    input [  3:0] load_valid,
    input [  3:0] load_tail_valid,
    input [  7:0] load_word,
    input [  3:0] load_end_valid,
    input [  3:0] load_end_status,
    input         job_idle,
    input         fill_buffer,
    input [  1:0] drain_state,
    input         drain_buffer,
    input [ 12:0] write_owed
);

  localparam [1:0] DRAIN_IDLE = 2'd0;

  // requests and beats hold until taken
  a_read_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rr_rd_req_valid && !dma_rd_req_ready) |=> (rr_rd_req_valid && $stable(
      rr_rd_req_addr
  ) && $stable(
      rr_rd_req_beats
  ) && $stable(
      rr_rd_req_region
  )))
  else $error("tf_rr: read request changed before it was taken");

  a_write_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rr_wr_req_valid && !dma_wr_req_ready) |=> (rr_wr_req_valid && $stable(
      rr_wr_req_addr
  ) && $stable(
      rr_wr_req_beats
  )))
  else $error("tf_rr: write request changed before it was taken");

  a_write_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rr_wr_valid && !dma_wr_ready) |=> (rr_wr_valid && $stable(
      rr_wr_data
  ) && $stable(
      rr_wr_strb
  ) && $stable(
      rr_wr_last
  )))
  else $error("tf_rr: write beat changed before it was taken");

  a_read_beats_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rr_rd_req_valid |-> (rr_rd_req_beats != 12'd0))
  else $error("tf_rr: read request of zero beats");

  // one engine at a time on the shared load bus
  a_load_one_engine :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      load_valid
  ) && $onehot0(
      load_tail_valid
  ) && $onehot0(
      load_end_valid
  ) && !((|load_valid) && (|load_tail_valid)))
  else $error("tf_rr: load bus driven for several engines or words at once");

  a_load_word_range :
  assert property (@(posedge clk) disable iff (!rst_n) (|load_valid) |-> (load_word < 8'd140))
  else $error("tf_rr: load word %0d past the largest sub-block", load_word);

  a_load_end_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|load_end_valid) |-> (load_end_status == 4'd0 || (load_end_status >= 4'd4 &&
                                                         load_end_status <= 4'd7)))
  else $error("tf_rr: load end with status %0d", load_end_status);

  // the fill and the drain never share a soft buffer
  a_buffer_owners :
  assert property (@(posedge clk) disable iff (!rst_n)
      (drain_state != DRAIN_IDLE) |-> (drain_buffer != fill_buffer))
  else $error("tf_rr: fill and drain both on soft buffer %0d", fill_buffer);

  a_idle_owes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) job_idle |-> (write_owed == 13'd0))
  else $error("tf_rr: fill idle with %0d HARQ write beats owed", write_owed);

endmodule

// Every read is answered before the job leaves the fill, and a job shows no
// new read or HARQ write request once it has seen a fault.
module tf_rr_job_chk (
    input       clk,
    input       rst_n,
    input [3:0] fill_state,
    input [7:0] read_outstanding,
    input [2:0] fill_queue,
    input [7:0] qm_abort_mask,
    input       job_start,
    input       fill_fault,
    input       fill_abort,
    input       rr_rd_req_valid,
    input       dma_rd_req_ready,
    input       write_request_push
);

  localparam [3:0] FILL_IDLE = 4'd0;
  localparam [3:0] FILL_QUIESCE = 4'd8;
  localparam [3:0] FILL_HANDOFF = 4'd9;

  // the queue of the job being loaded is reset
  logic [7:0] abort_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_before <= 8'd0;
    else abort_before <= qm_abort_mask;
  end

  c_queue_reset_in_load :
  cover property (@(posedge clk) disable iff (!rst_n)
      fill_state != FILL_IDLE && fill_state != FILL_QUIESCE && $past(fill_state) != FILL_IDLE &&
      qm_abort_mask[fill_queue] && !abort_before[fill_queue]);

  a_reads_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fill_state == FILL_HANDOFF || fill_state == FILL_IDLE) |->
      (read_outstanding == 8'd0 && !rr_rd_req_valid))
  else
    $error(
        "tf_rr: job handed on or idle with %0d reads open or a read request shown", read_outstanding
    );

  // A fault of the job, from the cycle after it until the next job starts.
  // The reset of the job's queue counts from the cycle in which it is seen.
  logic faulted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) faulted <= 1'b0;
    else if (job_start) faulted <= 1'b0;
    else if (fill_fault) faulted <= 1'b1;
  end

  wire stopped = faulted || (fill_state != FILL_IDLE && fill_abort);

  a_no_read_after_fault :
  assert property (@(posedge clk) disable iff (!rst_n) (stopped && rr_rd_req_valid) |-> $past(
      rr_rd_req_valid && !dma_rd_req_ready
  ))
  else $error("tf_rr: new read request of queue %0d after a fault", fill_queue);

  a_no_write_after_fault :
  assert property (@(posedge clk) disable iff (!rst_n) stopped |-> !write_request_push)
  else $error("tf_rr: new HARQ write request of queue %0d after a fault", fill_queue);

endmodule

// HARQ write credits and requested beats
module tf_rr_harq_chk (
    input        clk,
    input        rst_n,
    input        data_push,
    input        write_fifo_in_ready,
    input        request_push,
    input        request_room,
    input [12:0] write_owed
);

  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) data_push |-> write_fifo_in_ready)
  else $error("tf_rr: HARQ write beat pushed into a full FIFO");

  a_request_room :
  assert property (@(posedge clk) disable iff (!rst_n) request_push |-> request_room)
  else $error("tf_rr: HARQ write request pushed without room");

  a_owed_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) !write_owed[12])
  else $error("tf_rr: more HARQ write beats than requested");

endmodule

// demapper groups hold until taken, and a job starts with the grant closed
module tf_rr_symbols_chk (
    input         clk,
    input         rst_n,
    input         start,
    input         closed,
    input         dmp_in_valid,
    input         dmp_in_ready,
    input [255:0] dmp_in_symbols,
    input [  2:0] dmp_in_count,
    input [  2:0] dmp_in_modulation,
    input [  1:0] dmp_in_correction,
    input         dmp_in_last,
    input [  6:0] pack_count
);

  a_group_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dmp_in_valid && !dmp_in_ready) |=> (dmp_in_valid && $stable(
      dmp_in_symbols
  ) && $stable(
      dmp_in_count
  ) && $stable(
      dmp_in_last
  ) && $stable(
      dmp_in_modulation
  ) && $stable(
      dmp_in_correction
  )))
  else $error("tf_rr_symbols: demapper group changed before it was taken");

  a_group_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmp_in_valid |-> (dmp_in_count >= 3'd1 && dmp_in_count <= 3'd4))
  else $error("tf_rr_symbols: demapper group of %0d symbols", dmp_in_count);

  a_start_closed :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> closed)
  else $error("tf_rr_symbols: job started with the previous demapper grant open");

  a_pack_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pack_count <= 7'd96)
  else $error("tf_rr_symbols: %0d LLR bytes packed, more than the buffer holds", pack_count);

endmodule

// the words of one fill window never share a bank of their stream
module tf_rr_route_chk (
    input        natural,
    input [ 7:0] word_valid,
    input [31:0] word_bank,
    input [23:0] lane_valid,
    input [95:0] lane_bank
);

  // Registers start random, so the words are not checked at time zero,
  // before the power-on reset has reached them.
  always_comb begin
    if ($time != 0 && natural) begin
      for (int a = 0; a < 24; a++) begin
        for (int b = a + 3; b < 24; b += 3) begin
          if (lane_valid[a] && lane_valid[b]) begin
            a_lane_bank_conflict :
            assert (lane_bank[4*a+:4] != lane_bank[4*b+:4])
            else $error("tf_rr_route: natural lanes %0d and %0d share a bank", a, b);
          end
        end
      end
    end

    // words 0 to 3 of stream 0 in slots 0 to 3, then two words of each of
    // streams 1 and 2
    if ($time != 0 && !natural) begin
      for (int a = 0; a < 8; a++) begin
        for (int b = a + 1; b < 8; b++) begin
          if (word_valid[a] && word_valid[b] && (a < 4) == (b < 4) && (a < 4 || a / 2 == b / 2))
          begin
            a_word_bank_conflict :
            assert (word_bank[4*a+:4] != word_bank[4*b+:4])
            else $error("tf_rr_route: words %0d and %0d of one stream in one bank", a, b);
          end
        end
      end
    end
  end

endmodule

// A stage-a read of the fill never hits a word that stage b or c has yet to
// write. In a natural pass this is the distance of four windows between two
// touches of one word, which must stay at least three cycles.
module tf_rr_fill_chk (
    input         clk,
    input         rst_n,
    input         pass_start,
    input [  2:0] pass_kind,
    input         pass_output,
    input         out_valid,
    input         out_room,
    input [ 26:0] buf_read_enable,
    input [188:0] buf_read_address,
    input         b_valid,
    input [ 26:0] b_bank_write,
    input [188:0] b_bank_address,
    input [ 26:0] c_bank_write,
    input [188:0] c_bank_address,
    input         b_read,
    input [  2:0] b_pass,
    input         fill_combine,
    input [ 31:0] b_lane_valid,
    input [ 31:0] b_lane_has,
    input [ 31:0] b_lane_null,
    input [255:0] b_lane_value,
    input [255:0] b_lane_old
);

  localparam [2:0] RR_PASS_FILL_CB = 3'd1;
  localparam [2:0] RR_PASS_FILL_NAT = 3'd4;

  // HARQ combining at the saturation bound
  logic harq_saturated;

  always_comb begin
    harq_saturated = 1'b0;
    for (int lane = 0; lane < 32; lane++) begin
      int sum;
      sum = int'($signed(b_lane_old[8*lane+:8])) + int'($signed(b_lane_value[8*lane+:8]));
      if (b_lane_valid[lane] && b_lane_has[lane] && !b_lane_null[lane] && (sum > 127 || sum < -127))
        harq_saturated = 1'b1;
    end
    harq_saturated = harq_saturated && b_valid && b_read && fill_combine &&
        (b_pass == RR_PASS_FILL_CB || b_pass == RR_PASS_FILL_NAT);
  end

  c_harq_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) harq_saturated);

  // HARQ output streamed by a circular-buffer fill lap
  bit fill_streams;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_streams <= 1'b0;
    else if (pass_start) fill_streams <= pass_output && pass_kind == RR_PASS_FILL_CB;
  end

  c_harq_output_from_fill_lap :
  cover property (@(posedge clk) disable iff (!rst_n) fill_streams && out_valid && out_room);

  always @(posedge clk) begin
    if (rst_n) begin
      for (int bank = 0; bank < 27; bank++) begin
        if (buf_read_enable[bank]) begin
          a_read_after_write_b :
          assert (!(b_valid && b_bank_write[bank] &&
                    b_bank_address[7*bank+:7] == buf_read_address[7*bank+:7]))
          else
            $error(
                "tf_rr_fill: bank %0d word %0d read before stage b wrote it",
                bank,
                buf_read_address[7*bank+:7]
            );
          a_read_after_write_c :
          assert (!(c_bank_write[bank] && c_bank_address[7*bank+:7] == buf_read_address[7*bank+:7]))
          else
            $error(
                "tf_rr_fill: bank %0d word %0d read while stage c writes it",
                bank,
                buf_read_address[7*bank+:7]
            );
        end
      end
    end
  end

endmodule

// stream 0 windows of all 32 rows
module tf_rr_window_chk (
    input        clk,
    input        rst_n,
    input        window_valid,
    input        take,
    input [ 2:0] window_pass,
    input [ 7:0] word_valid,
    input [31:0] lane_valid
);

  localparam [2:0] RR_PASS_FILL_CB = 3'd1;

  c_stream0_window_32_rows :
  cover property (@(posedge clk) disable iff (!rst_n)
      window_valid && take && window_pass == RR_PASS_FILL_CB && word_valid == 8'h0f &&
      lane_valid == 32'hffff_ffff);

endmodule

// Once the first word of a drain has gone, the aligner never waits for a
// group of the tile while the word FIFO has room.
module tf_rr_drain_chk (
    input       clk,
    input       rst_n,
    input       start,
    input       stop,
    input       seq_run,
    input       word_push,
    input [2:0] fifo_count
);

  bit drain_sent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_sent <= 1'b0;
    else if (start) drain_sent <= 1'b0;
    else if (word_push) drain_sent <= 1'b1;
  end

  a_drain_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (drain_sent && seq_run && !stop && !start && fifo_count < 3'd4) |-> word_push)
  else $error("tf_rr_drain: aligner waits for a group with room in the FIFO");

endmodule

// The drain takes a group only from a slot that holds its row group, and the
// loader reads into a slot only after the last group of its previous row
// group was taken.
module tf_rr_tile_chk (
    input       clk,
    input       rst_n,
    input       start,
    input       stop,
    input       load_issue,
    input [1:0] load_slot,
    input [5:0] load_group,
    input       read_valid,
    input [1:0] read_slot,
    input       group_take,
    input       group_valid,
    input       take_past,
    input [8:0] take_row,
    input [1:0] take_slot
);

  int held[4];
  int freed[4];
  int read_group;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || start) begin
      for (int q = 0; q < 4; q++) begin
        held[q]  <= -1;
        freed[q] <= -1;
      end
    end else begin
      if (load_issue) read_group <= load_group;
      if (read_valid && !stop) held[read_slot] <= read_group;
      if (group_take && take_row[2:0] == 3'd7) freed[take_slot] <= take_row[8:3];
    end
  end

  always @(posedge clk) begin
    if (rst_n && !start) begin
      if (group_take) begin
        a_take_valid :
        assert (group_valid)
        else $error("tf_rr_tile: group taken while not valid");
        if (!take_past) begin
          a_take_holds :
          assert (held[take_slot] == int'(take_row[8:3]))
          else
            $error(
                "tf_rr_tile: row %0d taken from slot %0d, which holds row group %0d",
                take_row,
                take_slot,
                held[take_slot]
            );
        end
      end

      if (load_issue && load_group != 6'd0) begin
        a_load_after_free :
        assert (freed[load_slot] == int'(load_group) - 1)
        else
          $error(
              "tf_rr_tile: row group %0d loaded into slot %0d before it was freed",
              load_group,
              load_slot
          );
      end
    end
  end

endmodule

// no bank is read and written at one address in the same cycle
module tf_rr_buffer_chk (
    input         clk,
    input         rst_n,
    input [ 26:0] read_enable,
    input [188:0] read_address,
    input [ 26:0] write_enable,
    input [188:0] write_address
);

  always @(posedge clk) begin
    if (rst_n) begin
      for (int bank = 0; bank < 27; bank++) begin
        a_read_write_collision :
        assert (!(read_enable[bank] && write_enable[bank] &&
                  read_address[7*bank+:7] == write_address[7*bank+:7]))
        else
          $error(
              "tf_rr_buffer: bank %0d read and written at word %0d", bank, read_address[7*bank+:7]
          );
      end
    end
  end

endmodule

bind tf_rr tf_rr_chk u_tf_rr_chk (.*);

bind tf_rr_job tf_rr_job_chk u_tf_rr_job_chk (.*);

bind tf_rr_fill tf_rr_fill_chk u_tf_rr_fill_chk (.*);

bind tf_rr_harq tf_rr_harq_chk u_tf_rr_harq_chk (.*);

bind tf_rr_symbols tf_rr_symbols_chk u_tf_rr_symbols_chk (.*);

bind tf_rr_route tf_rr_route_chk u_tf_rr_route_chk (.*);


bind tf_rr_window tf_rr_window_chk u_tf_rr_window_chk (.*);

bind tf_rr_drain tf_rr_drain_chk u_tf_rr_drain_chk (.*);

bind tf_rr_tile tf_rr_tile_chk u_tf_rr_tile_chk (.*);

bind tf_rr_buffer tf_rr_buffer_chk u_tf_rr_buffer_chk (.*);

// The fold reads a store row only after its last write, within the N
// indices of the job, and the first lap loads exactly N values.
module tf_rr_fold_chk (
    input        clk,
    input        rst_n,
    input        stop,
    input [15:0] size,
    input        fold_start,
    input [19:0] fold_count,
    input        fold_consume,
    input [ 5:0] fold_take,
    input [ 8:0] fold_row,
    input        add_valid,
    input [ 8:0] add_row,
    input        write_valid,
    input [ 8:0] write_row,
    input        load_valid,
    input [ 8:0] load_row,
    input        fold_run,
    input        fold_hazard
);

  // laps of one or two rows wait for their own write
  c_fold_hazard_wait :
  cover property (@(posedge clk) disable iff (!rst_n) fold_run && fold_hazard && !stop);

  always @(posedge clk) begin
    if (rst_n && fold_consume) begin
      a_fold_read_after_add :
      assert (!(add_valid && add_row == fold_row))
      else $error("tf_rr_fold: row %0d read before its add was written", fold_row);
      a_fold_read_after_write :
      assert (!(write_valid && write_row == fold_row))
      else $error("tf_rr_fold: row %0d read while it is written", fold_row);
      a_fold_index :
      assert (fold_take != 6'd0 && {fold_row, 5'd0} + {8'd0, fold_take} <= {2'b00, size})
      else $error("tf_rr_fold: row %0d with %0d values past N = %0d", fold_row, fold_take, size);
    end
    if (rst_n && load_valid) begin
      a_fold_load_index :
      assert ({2'b00, load_row, 5'd0} < size)
      else $error("tf_rr_fold: first-lap row %0d past N = %0d", load_row, size);
    end
    if (rst_n && fold_start && !stop) begin
      a_fold_count :
      assert (fold_count != 20'd0)
      else $error("tf_rr_fold: fold started with no values");
    end
  end

endmodule

// The first lap loads every non-null position once.
module tf_rr_fill_store_chk (
    input        clk,
    input        rst_n,
    input        store_flush,
    input [15:0] store_index,
    input [15:0] usable
);

  always @(posedge clk) begin
    if (rst_n && store_flush) begin
      a_store_index_end :
      assert (store_index == usable)
      else $error("tf_rr_fill: first lap loaded %0d values into the store, N = %0d", store_index,
                  usable);
    end
  end

endmodule

bind tf_rr_fold tf_rr_fold_chk u_tf_rr_fold_chk (.*);

bind tf_rr_fill tf_rr_fill_store_chk u_tf_rr_fill_store_chk (.*);
