// Formal harness of tf_ilv_net at 3 lanes, 2 banks and depth 4. One entry,
// chosen freely by the solver, is followed from its push to its write.
module tf_ilv_net_formal (
    input       clk,
    input [2:0] push_free,
    input [2:0] push_bank,
    input [5:0] push_data,
    input       pick,
    input [1:0] pick_lane
);

  localparam LANES = 3;
  localparam BANKS = 2;
  localparam WIDTH = 2;
  localparam DEPTH = 4;

  reg                    rst_n = 1'b0;
  wire [      LANES-1:0] in_valid;
  wire [      LANES-1:0] in_bank;
  wire [      BANKS-1:0] out_valid;
  wire [BANKS*WIDTH-1:0] out_data;
  wire                   net_room;
  wire                   net_empty;

  always @(posedge clk) rst_n <= 1'b1;

  // the stall contract: nothing is offered while the network asks for room
  assign in_valid = push_free & {LANES{net_room && rst_n}};
  assign in_bank  = {push_bank[2], push_bank[1], push_bank[0]};

  tf_ilv_net #(
      .LANES     (LANES),
      .BANKS     (BANKS),
      .BANK_WIDTH(1),
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .ROOM      (LANES)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_bank  (in_bank),
      .in_data  (push_data),
      .out_valid(out_valid),
      .out_data (out_data),
      .net_room (net_room),
      .net_empty(net_empty)
  );

  // occupancy from the ports
  reg  [2:0] model_count[0:BANKS-1];
  wire [1:0] push_count [0:BANKS-1];

  assign push_count[0] = {1'b0, in_valid[0] && !in_bank[0]} + {1'b0, in_valid[1] && !in_bank[1]} +
      {1'b0, in_valid[2] && !in_bank[2]};
  assign push_count[1] = {1'b0, in_valid[0] && in_bank[0]} + {1'b0, in_valid[1] && in_bank[1]} +
      {1'b0, in_valid[2] && in_bank[2]};

  // the followed entry
  reg tracking = 1'b0;
  reg track_bank;
  reg [2:0] track_ahead;
  reg [WIDTH-1:0] track_data;
  wire chosen = pick && (pick_lane < 2'd3) && in_valid[pick_lane] && (!tracking);
  wire chosen_bank = in_bank[pick_lane];
  wire [1:0] chosen_rank = {1'b0, (pick_lane > 2'd0) && in_valid[0] && (in_bank[0] == chosen_bank)} +
      {1'b0, (pick_lane > 2'd1) && in_valid[1] && (in_bank[1] == chosen_bank)};
  wire [2:0] chosen_held = model_count[chosen_bank];

  integer bank;
  always @(posedge clk) begin
    if (!rst_n) begin
      model_count[0] <= 3'd0;
      model_count[1] <= 3'd0;
      tracking <= 1'b0;
    end else begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        model_count[bank] <= model_count[bank] + {1'b0, push_count[bank]} -
            {2'b00, out_valid[bank]};
      end
      if (tracking) begin
        if (track_ahead == 3'd0) tracking <= 1'b0;
        else if (out_valid[track_bank]) track_ahead <= track_ahead - 3'd1;
      end else if (chosen) begin
        tracking    <= 1'b1;
        track_bank  <= chosen_bank;
        track_data  <= push_data[pick_lane*WIDTH+:WIDTH];
        track_ahead <= chosen_held - {2'b00, chosen_held != 3'd0} + {1'b0, chosen_rank};
      end
    end
  end

  // A write per cycle while entries are held, no overflow, and the followed
  // entry is written exactly at the pop the order predicts, with its data.
  always @(posedge clk) begin
    if (rst_n) begin
      a_write_when_held_0 : assert (out_valid[0] == (model_count[0] != 3'd0));
      a_write_when_held_1 : assert (out_valid[1] == (model_count[1] != 3'd0));
      a_no_overflow_0 : assert (model_count[0] <= DEPTH);
      a_no_overflow_1 : assert (model_count[1] <= DEPTH);
      a_bounded_wait : assert (!tracking || track_ahead < DEPTH);
      // the DUT state agrees with the model, which makes the proof inductive
      a_count_0 : assert ({1'b0, dut.g_bank[0].entry_count} == model_count[0]);
      a_count_1 : assert ({1'b0, dut.g_bank[1].entry_count} == model_count[1]);
      a_pointers_0 :
      assert (dut.g_bank[0].write_pointer - dut.g_bank[0].read_pointer == model_count[0][1:0]);
      a_pointers_1 :
      assert (dut.g_bank[1].write_pointer - dut.g_bank[1].read_pointer == model_count[1][1:0]);
      if (tracking) begin
        a_followed_held : assert (track_ahead < model_count[track_bank]);
        a_followed_stored :
        assert (track_bank ?
            dut.g_bank[1].fifo_entry[dut.g_bank[1].read_pointer + track_ahead[1:0]] == track_data :
            dut.g_bank[0].fifo_entry[dut.g_bank[0].read_pointer + track_ahead[1:0]] == track_data);
      end
      if (tracking && track_ahead == 3'd0) begin
        a_written_once :
        assert (out_valid[track_bank] && out_data[track_bank*WIDTH+:WIDTH] == track_data);
      end
    end
  end

endmodule
