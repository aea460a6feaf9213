// Invariants of the interleaver and its write networks

// Write network order and room. We model the occupancy from the network's
// own ports and follow one entry at a time from its push to its pop.
module tf_ilv_net_chk #(
    parameter LANES = 8,
    parameter BANKS = 8,
    parameter BANK_WIDTH = 3,
    parameter WIDTH = 8,
    parameter DEPTH = 32
) (
    input                        clk,
    input                        rst_n,
    input [           LANES-1:0] in_valid,
    input [LANES*BANK_WIDTH-1:0] in_bank,
    input [     LANES*WIDTH-1:0] in_data,
    input [           BANKS-1:0] out_valid,
    input [     BANKS*WIDTH-1:0] out_data
);

  int               model_count [BANKS];
  int               push_count  [BANKS];
  bit               tracking;
  int               track_bank;
  int               track_ahead;
  logic [WIDTH-1:0] track_data;
  bit               track_due;
  int               pick_lane;
  int               pick_rank;
  int               rotation;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) push_count[bank] = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (in_valid[lane]) push_count[in_bank[lane*BANK_WIDTH+:BANK_WIDTH]]++;
    end

    // followed lane, rotating
    pick_lane = -1;
    for (int offset = LANES - 1; offset >= 0; offset--) begin
      if (in_valid[(rotation+offset)%LANES]) pick_lane = (rotation + offset) % LANES;
    end

    pick_rank = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (pick_lane >= 0 && lane < pick_lane && in_valid[lane] &&
          in_bank[lane*BANK_WIDTH+:BANK_WIDTH] == in_bank[pick_lane*BANK_WIDTH+:BANK_WIDTH])
        pick_rank++;
    end
  end

  assign track_due = tracking && (track_ahead == 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) model_count[bank] <= 0;
      tracking <= 1'b0;
      rotation <= 0;
    end else begin
      rotation <= (rotation + 1) % LANES;
      for (int bank = 0; bank < BANKS; bank++) begin
        model_count[bank] <= model_count[bank] + push_count[bank] - (out_valid[bank] ? 1 : 0);
      end

      if (tracking) begin
        if (track_ahead == 0) tracking <= 1'b0;
        else if (out_valid[track_bank]) track_ahead <= track_ahead - 1;
      end

      if ((!tracking || track_due) && pick_lane >= 0) begin
        tracking <= 1'b1;
        track_bank <= int'(in_bank[pick_lane*BANK_WIDTH+:BANK_WIDTH]);
        track_data <= in_data[pick_lane*WIDTH+:WIDTH];
        // entries held, less this cycle's pop, plus lower lanes to the same bank
        track_ahead <= model_count[in_bank[pick_lane*BANK_WIDTH+:BANK_WIDTH]] -
            ((model_count[in_bank[pick_lane*BANK_WIDTH+:BANK_WIDTH]] > 0) ? 1 : 0) + pick_rank;
      end
    end
  end

  genvar checked_bank;
  for (checked_bank = 0; checked_bank < BANKS; checked_bank++) begin : g_bank
    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        model_count[checked_bank] + push_count[checked_bank] - (out_valid[checked_bank] ? 1 : 0) <= DEPTH)
    else
      $error(
          "tf_ilv_net bank %0d takes %0d entries with %0d of %0d held",
          checked_bank,
          push_count[checked_bank],
          model_count[checked_bank],
          DEPTH
      );

    a_writes_when_held :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid[checked_bank] == (model_count[checked_bank] != 0))
    else
      $error(
          "tf_ilv_net bank %0d write %0b with %0d entries held",
          checked_bank,
          out_valid[checked_bank],
          model_count[checked_bank]
      );
  end

  a_entry_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_due |-> (out_valid[track_bank] && out_data[track_bank*WIDTH+:WIDTH] == track_data))
  else $error("tf_ilv_net entry for bank %0d lost or out of order", track_bank);

  // every lane writes to one bank in the same cycle
  logic all_lanes_one_bank;

  always_comb begin
    all_lanes_one_bank = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (push_count[bank] == LANES) all_lanes_one_bank = 1'b1;
    end
  end

  c_all_lanes_one_bank :
  cover property (@(posedge clk) disable iff (!rst_n) all_lanes_one_bank);

endmodule

// QPP occupancy, the natural bank of direct results, and the QPP table port
module tf_ilv_chk (
    input         clk,
    input         rst_n,
    input         stall,
    input         ilv_mode_q,
    input         ilv_decoder_q,
    input [  7:0] net_in_valid,
    input [ 23:0] net_in_bank,
    input [  7:0] net_out_valid,
    input [  7:0] write_valid,
    input [223:0] write_tag,
    input         ilv_start,
    input         ilv_idle,
    input         qpp_read_enable,
    input         qpp_generating
);

  int held[8];
  bit collision;
  bit [7:0] banks_hit;
  bit same_cycle_repeat;

  always_comb begin
    banks_hit = '0;
    same_cycle_repeat = 1'b0;
    for (int lane = 0; lane < 8; lane++) begin
      if (net_in_valid[lane]) begin
        if (banks_hit[net_in_bank[lane*3+:3]]) same_cycle_repeat = 1'b1;
        banks_hit[net_in_bank[lane*3+:3]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < 8; bank++) held[bank] <= 0;
      collision <= 1'b0;
    end else begin
      for (int bank = 0; bank < 8; bank++) begin
        held[bank] <= held[bank] + $countones(net_in_valid & {
              net_in_bank[21+:3] == 3'(bank),
              net_in_bank[18+:3] == 3'(bank),
              net_in_bank[15+:3] == 3'(bank),
              net_in_bank[12+:3] == 3'(bank),
              net_in_bank[9+:3] == 3'(bank),
              net_in_bank[6+:3] == 3'(bank),
              net_in_bank[3+:3] == 3'(bank),
              net_in_bank[0+:3] == 3'(bank)
            }) - (net_out_valid[bank] ? 1 : 0);
      end
      if (ilv_start) collision <= 1'b0;
      else if (same_cycle_repeat) collision <= 1'b1;
    end
  end

  // In QPP mode two units meet in one bank only at a repeated position, which
  // the check reports, so the one-entry bound applies until that happens.
  genvar checked_bank;
  for (checked_bank = 0; checked_bank < 8; checked_bank++) begin : g_bank
    a_qpp_single_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ilv_mode_q == 1'b0 && !collision && !same_cycle_repeat) |=> (held[checked_bank] <= 1 || collision))
    else $error("tf_ilv bank %0d holds %0d entries in QPP mode", checked_bank, held[checked_bank]);
  end

  genvar unit;
  for (unit = 0; unit < 8; unit++) begin : g_unit
    a_direct_own_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        (write_valid[unit] && !stall && !ilv_decoder_q) |-> write_tag[unit*28+25+:3] == 3'(unit))
    else $error("tf_ilv unit %0d natural result outside its own bank", unit);
  end

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ilv_start |-> ilv_idle)
  else $error("tf_ilv started with writes still in the network");

  a_qpp_table_built :
  assert property (@(posedge clk) disable iff (!rst_n) qpp_read_enable |-> !qpp_generating)
  else $error("tf_ilv QPP table read while it is being built");

endmodule

// Table set access, table read requests and the loader handshake
module tf_ilv_load_chk (
    input        clk,
    input        rst_n,
    input        table_load_valid,
    input [ 2:0] load_state,
    input        load_writing,
    input        load_set,
    input        table_read_enable,
    input        table_read_set,
    input [ 1:0] table_load_held,
    input        ilv_table_ready,
    input        ilv_table_load_set,
    input        table_rd_req_valid,
    input        table_rd_req_ready,
    input [39:0] table_rd_req_addr,
    input [11:0] table_rd_req_beats,
    input        request_shown,
    input        load_abort,
    input [ 5:0] request_credit_used
);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_rd_req_valid && !table_rd_req_ready |=> table_rd_req_valid && $stable(
      {table_rd_req_addr, table_rd_req_beats}
  ))
  else $error("tf_ilv table read request changed before it was taken");

  a_request_one_burst :
  assert property (@(posedge clk) disable iff (!rst_n) table_rd_req_valid |->
      (table_rd_req_beats != 12'd0 &&
       {8'd0, table_rd_req_addr[8:5]} + table_rd_req_beats <= 12'd16))
  else $error("tf_ilv table read of %0d beats is not one burst", table_rd_req_beats);

  a_no_request_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      (table_rd_req_valid && !request_shown) |-> !load_abort)
  else $error("tf_ilv table read requested for an aborted load");

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) request_credit_used <= 6'd32)
  else $error("tf_ilv table reads exceed the read buffer (%0d beats)", request_credit_used);

  a_load_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) table_load_valid |-> load_state == 3'd0)
  else $error("tf_ilv table load requested while a load runs");

  a_loaded_set_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (load_writing && table_read_enable) |-> table_read_set != load_set)
  else $error("tf_ilv table set %0d read while it is loaded", load_set);

  a_held_set_kept :
  assert property (@(posedge clk) disable iff (!rst_n) load_writing |-> !table_load_held[load_set])
  else $error("tf_ilv table set %0d loaded while held", load_set);

endmodule

bind tf_ilv_net tf_ilv_net_chk #(
    .LANES     (LANES),
    .BANKS     (BANKS),
    .BANK_WIDTH(BANK_WIDTH),
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH)
) u_tf_ilv_net_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_bank  (in_bank),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_data (out_data)
);

bind tf_ilv tf_ilv_chk u_tf_ilv_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .stall          (stall),
    .ilv_mode_q     (ilv_mode_q),
    .ilv_decoder_q  (ilv_decoder_q),
    .net_in_valid   (net_in_valid),
    .net_in_bank    (net_in_bank),
    .net_out_valid  (net_out_valid),
    .write_valid    (write_valid),
    .write_tag      (write_tag),
    .ilv_start      (ilv_start),
    .ilv_idle       (ilv_idle),
    .qpp_read_enable(read_enable && read_valid && qpp_interleaved),
    .qpp_generating (qpp_interleaved && !qpp_ready)
);

bind tf_ilv_load tf_ilv_load_chk u_tf_ilv_load_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .table_load_valid   (table_load_valid),
    .load_state         (load_state),
    .load_writing       (load_writing),
    .load_set           (load_set),
    .table_read_enable  (table_read_enable),
    .table_read_set     (table_read_set),
    .table_load_held    (table_load_held),
    .ilv_table_ready    (ilv_table_ready),
    .ilv_table_load_set (ilv_table_load_set),
    .table_rd_req_valid (table_rd_req_valid),
    .table_rd_req_ready (table_rd_req_ready),
    .table_rd_req_addr  (table_rd_req_addr),
    .table_rd_req_beats (table_rd_req_beats),
    .request_shown      (request_shown),
    .load_abort         (load_abort),
    .request_credit_used(request_credit_used)
);
