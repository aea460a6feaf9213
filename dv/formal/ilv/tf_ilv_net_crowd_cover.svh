// Crowd covers of the ilv_net harnesses, on the arrivals the harness counts for crowd_bank

  // Every lane on one FIFO in one cycle. With the FIFO at the stall limit
  // (DEPTH - ROOM) before that cycle, lanes keep arriving for STALL_DELAY
  // more cycles, and the FIFO then holds as many entries as the contract
  // lets it get, with net_room low.
  localparam integer PEAK = DEPTH - ROOM + (STALL_DELAY + 1) * (LANES - 1);

  wire crowd = (in_valid == {LANES{1'b1}}) && (crowd_arrivals == LANES);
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
