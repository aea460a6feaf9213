// Handshakes, buffer ownership and write accounting of tf_rr
module tf_rr_chk (
    input         clk,
    input         rst_n,
    input         cmd_valid,
    input         cmd_ready,
    input [743:0] cmd_job,
    input         cmd_cancel,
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
    input [  3:0] load_ready,
    input [  2:0] load_bank,
    input [  7:0] load_word,
    input [  3:0] load_tail_valid,
    input [  3:0] load_end_valid,
    input [  3:0] load_end_status,
    input [  3:0] fill_state,
    input         fill_buffer,
    input [  1:0] drain_state,
    input         drain_buffer,
    input [  5:0] read_outstanding,
    input [ 12:0] write_owed,
    input         data_push,
    input         write_fifo_in_ready,
    input         write_request_push,
    input         write_request_room
);

  localparam FORMAT_BIT = 7 + 5;
  localparam [3:0] FILL_IDLE = 4'd0;
  localparam [3:0] FILL_HANDOFF = 4'd9;
  localparam [1:0] DRAIN_IDLE = 2'd0;

  // symbol input is not built, tf_sch must not send it
  a_no_symbol_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_valid && cmd_ready && !cmd_cancel) |-> (cmd_job[FORMAT_BIT+:2] != 2'd2))
  else $error("tf_rr: load command with symbol input (format 2)");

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

  // every read is answered before the job leaves the fill
  a_reads_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fill_state == FILL_HANDOFF) |-> (read_outstanding == 6'd0))
  else $error("tf_rr: job handed to the drain with %0d reads open", read_outstanding);

  // HARQ write data: credits keep the FIFO from overflowing, and no beat
  // is pushed that no request asked for
  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) data_push |-> write_fifo_in_ready)
  else $error("tf_rr: HARQ write beat pushed into a full FIFO");

  a_request_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_request_push |-> write_request_room)
  else $error("tf_rr: HARQ write request pushed without room");

  a_owed_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) !write_owed[12])
  else $error("tf_rr: more HARQ write beats than requested");

  a_idle_owes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fill_state == FILL_IDLE) |-> (write_owed == 13'd0))
  else $error("tf_rr: fill idle with %0d HARQ write beats owed", write_owed);

endmodule

// lanes of one soft-buffer access never meet in a bank
module tf_rr_route_chk (
    input [24-1:0] lane_valid,
    input [48-1:0] lane_sub,
    input [96-1:0] lane_bank
);

  // Registers start random, so the lanes are not checked at time zero,
  // before the power-on reset has reached them.
  always_comb begin
    for (int a = 0; a < 24; a++) begin
      for (int b = a + 1; b < 24; b++) begin
        if ($time != 0 && lane_valid[a] && lane_valid[b]) begin
          a_bank_conflict :
          assert ({lane_sub[2*a+:2], lane_bank[4*a+:4]} != {lane_sub[2*b+:2], lane_bank[4*b+:4]})
          else $error("tf_rr_route: lanes %0d and %0d share a bank", a, b);
        end
      end
    end
  end

endmodule

bind tf_rr tf_rr_chk u_tf_rr_chk (.*);

bind tf_rr_route tf_rr_route_chk u_tf_rr_route_chk (
    .lane_valid(lane_valid),
    .lane_sub  (lane_sub),
    .lane_bank (lane_bank)
);
