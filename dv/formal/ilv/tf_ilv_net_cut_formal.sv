// Formal harness of tf_ilv_net, split at the lane network
//
// Each FIFO's lane network is proved in two steps, and the FIFOs behind it in
// a third, each step taking the rules of the steps before as given. PART
// selects the step:
//   1  every lane's rank and the push count agree with the lane order, and
//      the lane order fills consecutive columns (on free probe inputs)
//   2  column write enables and data follow from those ranks
//   3  FIFO order, count and room, with the network outputs cut free
//   0  everything checked at once, for the cover
// Parts 1 and 2 hold in any state, so their proofs need one step. The .sby
// files of parts 2 and 3 cut the signals they take as given free. One entry,
// chosen by the solver as the nth entry of one FIFO in one cycle, is followed
// from its push to its write.
module tf_ilv_net_cut_formal #(
    parameter LANES = 16,
    parameter BANKS = 16,
    parameter BANK_WIDTH = 4,
    parameter DEPTH = 48,
    parameter ROOM = 32,
    parameter WIDTH = 1,
    parameter STALL_DELAY = 1,
    parameter PART = 0,
    localparam RANK_WIDTH = $clog2(LANES),
    localparam LANE_RANK_WIDTH = RANK_WIDTH + 1
) (
    input                        clk,
    input [           LANES-1:0] push_free,
    input [LANES*BANK_WIDTH-1:0] push_bank,
    input [     LANES*WIDTH-1:0] push_data,
    input                        pick,
    input [      BANK_WIDTH-1:0] pick_bank,
    input [      RANK_WIDTH-1:0] pick_rank,
    input [           LANES-1:0] probe_hit,
    input [     LANES*WIDTH-1:0] probe_data,
    input [      RANK_WIDTH-1:0] probe_base,
    input [LANES*LANE_RANK_WIDTH-1:0] probe_rank
);

  localparam COUNT_WIDTH = $clog2(DEPTH + 1) + 1;
  localparam COLUMN_WIDTH = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer COLUMNS = 1 << COLUMN_WIDTH;
  localparam SLOT_WIDTH = $clog2(DEPTH) + 1;
  localparam RANK_CHECK = (PART == 0) || (PART == 1);
  localparam RANK_GIVEN = (PART == 2);
  localparam ORDER_FILLS = (PART == 0) || (PART == 1);
  localparam PUSH_GIVEN = (PART == 3);
  localparam COLUMN_CHECK = (PART == 0) || (PART == 2);
  localparam COLUMN_GIVEN = (PART == 3);
  localparam ORDER_CHECK = (PART == 0) || (PART == 3);

  reg                    rst_n = 1'b0;
  wire [      LANES-1:0] in_valid;
  wire [      BANKS-1:0] out_valid;
  wire [BANKS*WIDTH-1:0] out_data;
  wire                   net_room;
  wire                   net_empty;

  always @(posedge clk) rst_n <= 1'b1;

  // stall contract
  //
  // A lane may offer an entry when net_room was high in any of the last
  // STALL_DELAY + 1 cycles. This contains the registered stall of tf_ilv,
  // where a request formed in cycle c stalls the units from cycle c + 1 on.
  reg  [STALL_DELAY:0] room_history;
  wire                 room_seen;

  always @(*) room_history[0] = net_room;

  genvar delay;
  generate
    for (delay = 1; delay <= STALL_DELAY; delay = delay + 1) begin : g_delay
      reg room_before = 1'b0;

      always @(posedge clk) room_before <= rst_n && room_history[delay-1];

      always @(*) room_history[delay] = room_before;
    end
  endgenerate

  assign room_seen = |room_history;
  assign in_valid  = push_free & {LANES{room_seen && rst_n}};

  tf_ilv_net #(
      .LANES     (LANES),
      .BANKS     (BANKS),
      .BANK_WIDTH(BANK_WIDTH),
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .ROOM      (ROOM)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_bank  (push_bank),
      .in_data  (push_data),
      .out_valid(out_valid),
      .out_data (out_data),
      .net_room (net_room),
      .net_empty(net_empty)
  );

  // entries of this cycle per FIFO, in lane order
  wire [  BANKS*COUNT_WIDTH-1:0] arrivals_all;
  wire [BANKS*COLUMNS*WIDTH-1:0] ranked_all;

  // occupancy from the ports
  reg  [        COUNT_WIDTH-1:0] model_count                                [0:BANKS-1];
  integer                        bank;

  // the followed entry
  reg                            tracking = 1'b0;
  reg  [         BANK_WIDTH-1:0] track_bank;
  reg  [        COUNT_WIDTH-1:0] track_ahead;
  reg  [              WIDTH-1:0] track_data;
  wire [        COUNT_WIDTH-1:0] pick_arrivals = arrivals_all[pick_bank*COUNT_WIDTH+:COUNT_WIDTH];
  wire [        COUNT_WIDTH-1:0] pick_held = model_count[pick_bank];
  wire chosen = pick && !tracking && (pick_bank < BANKS) && (pick_rank < pick_arrivals);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (bank = 0; bank < BANKS; bank = bank + 1) model_count[bank] <= {COUNT_WIDTH{1'b0}};
      tracking <= 1'b0;
    end else begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        model_count[bank] <= model_count[bank] + arrivals_all[bank*COUNT_WIDTH+:COUNT_WIDTH] -
            {{(COUNT_WIDTH - 1) {1'b0}}, out_valid[bank]};
      end
      if (tracking) begin
        if (track_ahead == {COUNT_WIDTH{1'b0}}) tracking <= 1'b0;
        else if (out_valid[track_bank]) track_ahead <= track_ahead - 1'b1;
      end else if (chosen) begin
        tracking    <= 1'b1;
        track_bank  <= pick_bank;
        track_data  <= ranked_all[(pick_bank*COLUMNS+pick_rank)*WIDTH+:WIDTH];
        track_ahead <= pick_held - {{(COUNT_WIDTH - 1) {1'b0}}, pick_held != 0} + pick_rank;
      end
    end
  end

  // FIFO slots are rows of COLUMNS interleaved columns, and the read and
  // write positions wrap at DEPTH
  function automatic [SLOT_WIDTH-1:0] wrap(input [SLOT_WIDTH:0] slot);
    wrap = (slot >= DEPTH) ? slot - DEPTH : slot;
  endfunction

  genvar index;
  genvar column;
  generate
    for (index = 0; index < BANKS; index = index + 1) begin : g_bank
      wire [LANES-1:0] hits = dut.g_bank[index].lane_hit;
      wire [LANES*LANE_RANK_WIDTH-1:0] lane_ranks;
      wire [COUNT_WIDTH-1:0] arrivals;
      wire [LANES*COUNT_WIDTH-1:0] ranks;
      wire [COLUMNS*WIDTH-1:0] ranked;
      wire order_ok;

      tf_ilv_net_rank_formal #(
          .LANES      (LANES),
          .WIDTH      (WIDTH),
          .COUNT_WIDTH(COUNT_WIDTH)
      ) u_rank (
          .hit      (hits),
          .data     (push_data),
          .base     (dut.g_bank[index].write_column),
          .lane_rank(lane_ranks),
          .arrivals (arrivals),
          .ranks    (ranks),
          .ranked   (ranked),
          .order_ok (order_ok)
      );

      assign arrivals_all[index*COUNT_WIDTH+:COUNT_WIDTH] = arrivals;
      assign ranked_all[index*COLUMNS*WIDTH+:COLUMNS*WIDTH] = ranked;

      // ranks
      always @(*) begin
        if (RANK_CHECK) a_push_count : assert (dut.g_bank[index].push_count == arrivals);
        if (PUSH_GIVEN) m_push_count : assume (dut.g_bank[index].push_count == arrivals);
        if (RANK_GIVEN) m_order : assume (order_ok);
      end

      genvar ranked_lane;
      for (ranked_lane = 0; ranked_lane < LANES; ranked_lane = ranked_lane + 1) begin : g_lane
        wire [LANE_RANK_WIDTH-1:0] lane_rank = dut.g_bank[index].lane_rank[ranked_lane];
        wire [COUNT_WIDTH-1:0] lane_before = ranks[ranked_lane*COUNT_WIDTH+:COUNT_WIDTH];
        wire hit = in_valid[ranked_lane] && push_bank[ranked_lane*BANK_WIDTH+:BANK_WIDTH] == index;

        assign lane_ranks[ranked_lane*LANE_RANK_WIDTH+:LANE_RANK_WIDTH] = lane_rank;

        always @(*) begin
          if (RANK_CHECK) a_hit : assert (hits[ranked_lane] == hit);
          if (RANK_CHECK) a_rank : assert (lane_rank == lane_before);
          if (RANK_GIVEN) m_rank : assume (lane_rank == lane_before);
        end
      end

      // columns
      //
      // The entry of rank r goes to column write_column + r, so a column is
      // written when its distance from the write column is below the
      // arrival count, with the entry of that rank.
      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        localparam [COLUMN_WIDTH-1:0] COLUMN_INDEX = column;
        wire [COLUMN_WIDTH-1:0] distance = COLUMN_INDEX - dut.g_bank[index].write_column;
        wire written = dut.g_bank[index].column_write[column];
        wire [WIDTH-1:0] data = dut.g_bank[index].column_data[column];

        always @(*) begin
          if (COLUMN_CHECK) begin
            a_column_write : assert (written == (distance < arrivals));
            a_column_data : assert (!written || data == ranked[distance*WIDTH+:WIDTH]);
          end
          if (COLUMN_GIVEN) begin
            m_column_write : assume (written == (distance < arrivals));
            m_column_data : assume (!written || data == ranked[distance*WIDTH+:WIDTH]);
          end
        end
      end

      // FIFO order
      if (ORDER_CHECK) begin : g_order
        wire [SLOT_WIDTH-1:0] read_slot =
            dut.g_bank[index].read_row * COLUMNS + dut.g_bank[index].read_column;
        wire [SLOT_WIDTH-1:0] write_slot =
            dut.g_bank[index].write_row * COLUMNS + dut.g_bank[index].write_column;
        wire [SLOT_WIDTH-1:0] held_slots = wrap(write_slot + DEPTH - read_slot);
        wire [SLOT_WIDTH-1:0] followed_slot = wrap(read_slot + track_ahead);
        wire [WIDTH-1:0] followed = dut.g_bank[index].fifo_entry[followed_slot];
        wire mine = tracking && track_bank == index;

        // Room seen d cycles ago bounds the count to d cycles of arrivals
        // above the stall limit. The overflow rule is not inductive without
        // this bound.
        reg [COUNT_WIDTH-1:0] count_limit;
        integer seen;

        always @(*) begin
          count_limit = DEPTH;
          for (seen = STALL_DELAY; seen >= 1; seen = seen - 1) begin
            if (room_history[seen]) count_limit = DEPTH - ROOM + seen * LANES;
          end
        end

        always @(posedge clk) begin
          if (rst_n) begin
            a_write_when_held : assert (out_valid[index] == (model_count[index] != 0));
            a_no_overflow : assert (model_count[index] <= DEPTH);
            a_room_kept : assert (model_count[index] <= count_limit);
            // the DUT state agrees with the model, which makes the proof inductive
            a_slots : assert (read_slot < DEPTH && write_slot < DEPTH);
            a_count : assert (dut.g_bank[index].entry_count == model_count[index]);
            a_pointers : assert (held_slots == wrap(model_count[index]));
            if (mine) begin
              a_followed_held : assert (track_ahead < model_count[index]);
              a_followed_stored : assert (followed == track_data);
            end
            if (mine && track_ahead == 0) begin
              a_written_once :
              assert (out_valid[index] && out_data[index*WIDTH+:WIDTH] == track_data);
            end
          end
        end
      end
    end
  endgenerate

  // lane order on free inputs
  wire [COUNT_WIDTH-1:0] probe_arrivals;
  wire [LANES*COUNT_WIDTH-1:0] probe_ranks;
  wire [COLUMNS*WIDTH-1:0] probe_ranked;
  wire probe_ok;

  tf_ilv_net_rank_formal #(
      .LANES      (LANES),
      .WIDTH      (WIDTH),
      .COUNT_WIDTH(COUNT_WIDTH)
  ) u_probe (
      .hit      (probe_hit),
      .data     (probe_data),
      .base     (probe_base),
      .lane_rank(probe_rank),
      .arrivals (probe_arrivals),
      .ranks    (probe_ranks),
      .ranked   (probe_ranked),
      .order_ok (probe_ok)
  );

  always @(*) begin
    if (ORDER_FILLS) a_order_fills : assert (probe_ok);
  end

  // Every lane on one FIFO in one cycle. With the FIFO at the stall limit
  // (DEPTH - ROOM) before that cycle, lanes keep arriving for STALL_DELAY
  // more cycles, and the FIFO then holds as many entries as the contract
  // lets it get, with net_room low.
  localparam integer PEAK = DEPTH - ROOM + (STALL_DELAY + 1) * (LANES - 1);

  wire [BANK_WIDTH-1:0] crowd_bank = push_bank[BANK_WIDTH-1:0];
  wire crowd = (in_valid == {LANES{1'b1}}) &&
      (arrivals_all[crowd_bank*COUNT_WIDTH+:COUNT_WIDTH] == LANES);
  reg crowd_last = 1'b0;
  reg [BANK_WIDTH-1:0] crowd_last_bank;

  always @(posedge clk) begin
    crowd_last <= rst_n && crowd;
    crowd_last_bank <= crowd_bank;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_every_lane_one_bank : cover (crowd);
      c_crowd_stall : cover (crowd_last && !net_room && model_count[crowd_last_bank] == PEAK);
    end
  end

endmodule
