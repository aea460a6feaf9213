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

// Half-bank reads, QPP occupancy, pacing, direct results and the QPP table
module tf_ilv_chk #(
    parameter int STALL_DELAY = 1
) (
    input         clk,
    input         rst_n,
    input         stall,
    input         ilv_mode_q,
    input         ilv_decoder_q,
    input         ilv_paced_q,
    input         ilv_read_copy_q,
    input [ 15:0] net_in_valid,
    input [ 63:0] net_in_bank,
    input [ 15:0] net_out_valid,
    input         net_room,
    input [ 15:0] write_valid,
    input [447:0] write_tag,
    input         ilv_start,
    input         ilv_idle,
    input         ilv_decoder,
    input         ilv_mode,
    input [ 13:0] ilv_k,
    input [ 13:0] ilv_f1,
    input [ 13:0] ilv_f2,
    input         qpp_read_enable,
    input         qpp_generating,
    input         qpp_permutes,
    input         qpp_wait,
    input         read_advance,
    input         read_pair_s1,
    input         read_capture,
    input         read_second,
    input [  1:0] read_half_s2,
    input [ 47:0] read_source,
    input [175:0] read_address,
    input [ 31:0] memory_enable,
    input [ 31:0] memory_write,
    input [319:0] memory_address
);

  localparam int Units = 8;
  localparam int Lanes = 16;
  localparam int Fifos = 16;

  // entries per FIFO in this cycle and held
  int pushes[Fifos];
  int held[Fifos];
  bit all_lanes_one_fifo;

  always_comb begin
    all_lanes_one_fifo = 1'b0;
    for (int fifo = 0; fifo < Fifos; fifo++) pushes[fifo] = 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (net_in_valid[lane]) pushes[net_in_bank[lane*4+:4]]++;
    end
    for (int fifo = 0; fifo < Fifos; fifo++) begin
      if (pushes[fifo] == Lanes) all_lanes_one_fifo = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int fifo = 0; fifo < Fifos; fifo++) held[fifo] <= 0;
    end else begin
      for (int fifo = 0; fifo < Fifos; fifo++) begin
        held[fifo] <= held[fifo] + pushes[fifo] - (net_out_valid[fifo] ? 1 : 0);
      end
    end
  end

  // A QPP pair that permutes sends the sixteen entries of a cycle to sixteen
  // FIFOs, except in a paced half-iteration, where the two steps of a pair
  // can share a half and the following stalled cycle drains the second.
  wire qpp_spread = (ilv_mode_q == 1'b0) && (!ilv_decoder_q || qpp_permutes);

  genvar checked_fifo;
  for (checked_fifo = 0; checked_fifo < Fifos; checked_fifo++) begin : g_fifo
    a_qpp_one_entry_per_cycle :
    assert property (@(posedge clk) disable iff (!rst_n)
        (qpp_spread && !ilv_paced_q) |-> pushes[checked_fifo] <= 1)
    else
      $error(
          "tf_ilv FIFO %0d takes %0d entries in one cycle of QPP with even M",
          checked_fifo,
          pushes[checked_fifo]
      );

    // The FIFOs are empty when a half-iteration starts, so the bound holds
    // from its first cycle.
    a_qpp_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        qpp_spread |-> held[checked_fifo] <= (ilv_paced_q ? 2 : 1))
    else $error("tf_ilv FIFO %0d holds %0d entries in QPP mode", checked_fifo, held[checked_fifo]);
  end

  c_all_lanes_one_fifo :
  cover property (@(posedge clk) disable iff (!rst_n) all_lanes_one_fifo);

  // odd-M QPP pairs that land in one half, paced
  bit paced_two_in_fifo;

  always_comb begin
    paced_two_in_fifo = 1'b0;
    for (int fifo = 0; fifo < Fifos; fifo++) begin
      if (pushes[fifo] == 2) paced_two_in_fifo = 1'b1;
    end
  end

  c_paced_two_entries :
  cover property (@(posedge clk) disable iff (!rst_n) qpp_spread && ilv_paced_q && paced_two_in_fifo);

  c_paced_interleaved_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_second && ilv_decoder_q && ilv_mode_q == 1'b0);

  // Stall contract of the write network, as the formal proof assumes it.
  // Entries may arrive while net_room is high or was high in one of the
  // last STALL_DELAY cycles.
  localparam int NetFree = Lanes;
  int room_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) room_age <= STALL_DELAY + 1;
    else if (net_room) room_age <= 1;
    else if (room_age <= STALL_DELAY) room_age <= room_age + 1;
  end

  a_net_stall_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|net_in_valid) |-> (net_room || room_age <= STALL_DELAY))
  else $error("tf_ilv write network takes entries %0d cycles after its room fell", room_age);

  // Room seen d cycles ago leaves at most d cycles of arrivals above the
  // stall limit of NetFree entries.
  for (genvar room_fifo = 0; room_fifo < Fifos; room_fifo++) begin : g_room
    a_net_room_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        room_age <= STALL_DELAY |-> held[room_fifo] <= NetFree + room_age * Lanes)
    else
      $error(
          "tf_ilv FIFO %0d holds %0d entries %0d cycles after room",
          room_fifo,
          held[room_fifo],
          room_age
      );
  end

  // Every step read in a cycle finds its half-bank of the read copy enabled
  // for a read at its address. Two steps that needed one half-bank at two
  // addresses in the same cycle would break this for one of them. The second
  // step of a paced pair is read one cycle after its stage 1, so its bank
  // and address are kept from then.
  logic [Lanes-1:0] read_now;
  logic [     23:0] second_source;
  logic [     87:0] second_address;

  always_ff @(posedge clk) begin
    if (read_advance) begin
      for (int unit = 0; unit < Units; unit++) begin
        second_source[unit*3+:3] <= read_source[(2*unit+1)*3+:3];
        second_address[unit*11+:11] <= read_address[(2*unit+1)*11+:11];
      end
    end
  end

  always_comb begin
    for (int unit = 0; unit < Units; unit++) begin
      read_now[2*unit]   = read_advance;
      read_now[2*unit+1] = (read_advance && read_pair_s1 && !ilv_paced_q) || read_second;
    end
  end

  genvar checked_lane;
  for (checked_lane = 0; checked_lane < Lanes; checked_lane++) begin : g_lane
    localparam int Unit = checked_lane / 2;
    wire [ 2:0] bank = (read_second && checked_lane % 2 == 1) ? second_source[Unit*3+:3] :
        read_source[checked_lane*3+:3];
    wire [10:0] address = (read_second && checked_lane % 2 == 1) ? second_address[Unit*11+:11] :
        read_address[checked_lane*11+:11];
    wire [4:0] memory = {bank, address[0], ilv_read_copy_q};

    a_half_bank_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_now[checked_lane] |-> (memory_enable[memory] && !memory_write[memory] &&
                                    memory_address[memory*10+:10] == address[10:1]))
    else
      $error(
          "tf_ilv read of unit %0d lane %0d at bank %0d address %0d not served",
          Unit,
          checked_lane % 2,
          bank,
          address
      );
  end

  // The units never see the second read of a paced pair, because the cycle
  // after its stage 1 is always stalled.
  a_paced_capture_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) read_capture |-> stall)
  else $error("tf_ilv paced pair without a stalled cycle after its stage 1");

  a_second_read_paced :
  assert property (@(posedge clk) disable iff (!rst_n) read_second |-> ilv_paced_q && !read_advance)
  else $error("tf_ilv second read outside a paced half-iteration");

  c_paced_same_half :
  cover property (@(posedge clk) disable iff (!rst_n) read_second && read_half_s2[0] == read_half_s2[1]);

  // natural results stay in their unit's bank, one per half
  genvar unit;
  for (unit = 0; unit < Units; unit++) begin : g_unit
    for (genvar lane = 0; lane < 2; lane++) begin : g_direct
      a_direct_own_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
          (write_valid[2*unit+lane] && !stall && !ilv_decoder_q) |->
          write_tag[(2*unit+lane)*28+25+:3] == 3'(unit))
      else $error("tf_ilv unit %0d lane %0d natural result outside its own bank", unit, lane);
    end

    a_direct_two_halves :
    assert property (@(posedge clk) disable iff (!rst_n)
        (write_valid[2*unit] && write_valid[2*unit+1] && !stall && !ilv_decoder_q) |->
        write_tag[(2*unit)*28+14] != write_tag[(2*unit+1)*28+14])
    else $error("tf_ilv unit %0d natural results of a pair in one half", unit);
  end

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ilv_start |-> ilv_idle)
  else $error("tf_ilv started with writes still in the network");

  a_qpp_table_built :
  assert property (@(posedge clk) disable iff (!rst_n) qpp_read_enable |-> !qpp_generating)
  else $error("tf_ilv QPP table read while it is being built");

  // Table-wait stall. The QPP table must be ready before the first
  // interleaved half-iteration even when the pair changes on every job, so a
  // test can forbid the stall with +forbid_table_wait.
  bit forbid_table_wait;
  int table_wait_cycles;

  initial forbid_table_wait = $test$plusargs("forbid_table_wait");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) table_wait_cycles <= 0;
    else if (qpp_wait) table_wait_cycles <= table_wait_cycles + 1;
  end

  a_no_table_wait :
  assert property (@(posedge clk) disable iff (!rst_n) forbid_table_wait |-> !qpp_wait)
  else $error("tf_ilv waits for the QPP table");

  c_table_wait :
  cover property (@(posedge clk) disable iff (!rst_n) qpp_wait);

  // QPP pair change between jobs, served without a table wait
  logic [41:0] last_pair;
  bit          have_pair;
  bit          pair_changed;
  bit          change_waited;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pair     <= 42'd0;
      have_pair     <= 1'b0;
      pair_changed  <= 1'b0;
      change_waited <= 1'b0;
    end else begin
      if (qpp_wait) change_waited <= 1'b1;
      if (qpp_read_enable && ilv_decoder_q) pair_changed <= 1'b0;
      if (ilv_start && ilv_mode == 1'b0 && !ilv_decoder) begin
        last_pair <= {ilv_k, ilv_f1, ilv_f2};
        have_pair <= 1'b1;
        if (have_pair && last_pair != {ilv_k, ilv_f1, ilv_f2}) begin
          pair_changed  <= 1'b1;
          change_waited <= qpp_wait;
        end
      end
    end
  end

  c_pair_change_no_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      qpp_read_enable && ilv_decoder_q && pair_changed && !change_waited && !qpp_wait);

  final begin
    if (table_wait_cycles != 0) begin
      $display("tf_ilv %m: %0d table-wait stall cycles", table_wait_cycles);
    end
  end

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

bind tf_ilv tf_ilv_chk #(
    .STALL_DELAY(STALL_DELAY)
) u_tf_ilv_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .stall          (stall),
    .ilv_mode_q     (ilv_mode_q),
    .ilv_decoder_q  (ilv_decoder_q),
    .ilv_paced_q    (ilv_paced_q),
    .ilv_read_copy_q(ilv_read_copy_q),
    .net_in_valid   (net_in_valid),
    .net_in_bank    (net_in_bank),
    .net_out_valid  (net_out_valid),
    .net_room       (net_room),
    .write_valid    (write_valid),
    .write_tag      (write_tag),
    .ilv_start      (ilv_start),
    .ilv_idle       (ilv_idle),
    .ilv_decoder    (ilv_decoder),
    .ilv_mode       (ilv_mode),
    .ilv_k          (ilv_k),
    .ilv_f1         (ilv_f1),
    .ilv_f2         (ilv_f2),
    .qpp_read_enable(read_enable && read_valid && qpp_interleaved),
    .qpp_generating (qpp_interleaved && !qpp_ready),
    .qpp_permutes   (qpp_permutes),
    .qpp_wait       (qpp_wait),
    .read_advance   (read_advance),
    .read_pair_s1   (read_pair_s1),
    .read_capture   (read_capture),
    .read_second    (read_second),
    .read_half_s2   (read_half_s2),
    .read_source    (read_source),
    .read_address   (read_address),
    .memory_enable  (memory_enable),
    .memory_write   (memory_write),
    .memory_address (memory_address)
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
