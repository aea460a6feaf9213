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

  `include "tf_ilv_net_harness.svh"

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
        `include "tf_ilv_net_fifo_checks.svh"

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
          if (rst_n) a_room_kept : assert (model_count[index] <= count_limit);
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

  wire [BANK_WIDTH-1:0] crowd_bank = push_bank[BANK_WIDTH-1:0];
  wire [COUNT_WIDTH-1:0] crowd_arrivals = arrivals_all[crowd_bank*COUNT_WIDTH+:COUNT_WIDTH];

  `include "tf_ilv_net_crowd_cover.svh"

endmodule
