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

  reg                    rst_n = 1'b0;
  wire [      LANES-1:0] in_valid;
  wire [      BANKS-1:0] out_valid;
  wire [BANKS*WIDTH-1:0] out_data;
  wire                   net_room;
  wire                   net_empty;

  always @(posedge clk) rst_n <= 1'b1;

  // stall contract
  //
  // With STALL_DELAY = 0 nothing is offered while net_room is low, as the
  // table loader does. With a delay d the stall reaches the lanes d cycles
  // after net_room falls, as in tf_ilv, whose engine registers the stall
  // request. We let a lane offer whenever net_room was high in any of the
  // last d + 1 cycles, which contains every delay up to d.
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
      wire [SLOT_WIDTH-1:0] read_slot =
          dut.g_bank[index].read_row * COLUMNS + dut.g_bank[index].read_column;
      wire [SLOT_WIDTH-1:0] write_slot =
          dut.g_bank[index].write_row * COLUMNS + dut.g_bank[index].write_column;
      wire [SLOT_WIDTH-1:0] held_slots = wrap(write_slot + DEPTH - read_slot);
      wire [SLOT_WIDTH-1:0] followed_slot = wrap(read_slot + track_ahead);
      wire [WIDTH-1:0] followed = dut.g_bank[index].fifo_entry[followed_slot];
      wire mine = tracking && track_bank == index;

      always @(posedge clk) begin
        if (rst_n) begin
          a_write_when_held : assert (out_valid[index] == (model_count[index] != 0));
          a_no_overflow : assert (model_count[index] <= DEPTH);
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
  endgenerate

  always @(posedge clk) begin
    if (rst_n) a_bounded_wait : assert (!tracking || track_ahead < DEPTH);
  end

  // Every lane on one bank in one cycle. With the bank at the stall limit
  // (DEPTH - ROOM) before that cycle, lanes keep arriving for STALL_DELAY
  // more cycles, and the bank then holds as many entries as the contract
  // lets it get, with net_room low.
  localparam integer PEAK = DEPTH - ROOM + (STALL_DELAY + 1) * (LANES - 1);

  wire [BANK_WIDTH-1:0] crowd_bank = push_bank[BANK_WIDTH-1:0];
  wire crowd = (in_valid == {LANES{1'b1}}) && (push_count[crowd_bank] == LANES);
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
