// Formal harness of tf_ilv_net, 3 lanes, 2 banks and depth 4 unless the
// parameters are set. One entry, chosen freely by the solver, is followed
// from its push to its write.
module tf_ilv_net_formal #(
    parameter LANES = 3,
    parameter BANKS = 2,
    parameter BANK_WIDTH = 1,
    parameter DEPTH = 4,
    parameter ROOM = 3,
    parameter WIDTH = 2,
    parameter STALL_DELAY = 0,
    localparam LANE_WIDTH = $clog2(LANES)
) (
    input                        clk,
    input [           LANES-1:0] push_free,
    input [LANES*BANK_WIDTH-1:0] push_bank,
    input [     LANES*WIDTH-1:0] push_data,
    input                        pick,
    input [      LANE_WIDTH-1:0] pick_lane
);

  localparam COUNT_WIDTH = $clog2(DEPTH + 1) + 1;

  `include "tf_ilv_net_harness.svh"

  // occupancy from the ports
  reg     [COUNT_WIDTH-1:0] model_count[0:BANKS-1];
  reg     [COUNT_WIDTH-1:0] push_count [0:BANKS-1];
  integer                   lane;
  integer                   bank;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      push_count[bank] = {COUNT_WIDTH{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (in_valid[lane] && push_bank[lane*BANK_WIDTH+:BANK_WIDTH] == bank) begin
          push_count[bank] = push_count[bank] + 1'b1;
        end
      end
    end
  end

  // the followed entry
  reg                    tracking = 1'b0;
  reg  [ BANK_WIDTH-1:0] track_bank;
  reg  [COUNT_WIDTH-1:0] track_ahead;
  reg  [      WIDTH-1:0] track_data;
  wire [ BANK_WIDTH-1:0] chosen_bank = push_bank[pick_lane*BANK_WIDTH+:BANK_WIDTH];
  wire                   chosen = pick && (pick_lane < LANES) && in_valid[pick_lane] && !tracking;
  reg  [COUNT_WIDTH-1:0] chosen_rank;
  wire [COUNT_WIDTH-1:0] chosen_held = model_count[chosen_bank];

  always @(*) begin
    chosen_rank = {COUNT_WIDTH{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane < pick_lane && in_valid[lane] &&
          push_bank[lane*BANK_WIDTH+:BANK_WIDTH] == chosen_bank) begin
        chosen_rank = chosen_rank + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (bank = 0; bank < BANKS; bank = bank + 1) model_count[bank] <= {COUNT_WIDTH{1'b0}};
      tracking <= 1'b0;
    end else begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        model_count[bank] <= model_count[bank] + push_count[bank] -
            {{(COUNT_WIDTH - 1) {1'b0}}, out_valid[bank]};
      end
      if (tracking) begin
        if (track_ahead == {COUNT_WIDTH{1'b0}}) tracking <= 1'b0;
        else if (out_valid[track_bank]) track_ahead <= track_ahead - 1'b1;
      end else if (chosen) begin
        tracking    <= 1'b1;
        track_bank  <= chosen_bank;
        track_data  <= push_data[pick_lane*WIDTH+:WIDTH];
        track_ahead <= chosen_held - {{(COUNT_WIDTH - 1) {1'b0}}, chosen_held != 0} + chosen_rank;
      end
    end
  end

  // A write per cycle while entries are held, no overflow, and the followed
  // entry is written exactly at the pop the order predicts, with its data.
  // FIFO slots are rows of COLUMNS interleaved columns, and the read and
  // write positions wrap at DEPTH
  localparam integer COLUMNS = 1 << $clog2(LANES);
  localparam SLOT_WIDTH = $clog2(DEPTH) + 1;

  function automatic [SLOT_WIDTH-1:0] wrap(input [SLOT_WIDTH:0] slot);
    wrap = (slot >= DEPTH) ? slot - DEPTH : slot;
  endfunction

  genvar index;
  generate
    for (index = 0; index < BANKS; index = index + 1) begin : g_bank
      `include "tf_ilv_net_fifo_checks.svh"
    end
  endgenerate

  always @(posedge clk) begin
    if (rst_n) a_bounded_wait : assert (!tracking || track_ahead < DEPTH);
  end

  wire [BANK_WIDTH-1:0] crowd_bank = push_bank[BANK_WIDTH-1:0];
  wire [COUNT_WIDTH-1:0] crowd_arrivals = push_count[crowd_bank];

  `include "tf_ilv_net_crowd_cover.svh"

endmodule
