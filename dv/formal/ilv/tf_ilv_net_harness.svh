// Reset, stall contract and tf_ilv_net instance shared by the ilv_net harnesses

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
  // request, so a request formed in cycle c stalls the units from cycle c + 1
  // on. We let a lane offer whenever net_room was high in any of the last
  // d + 1 cycles, which contains every delay up to d.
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
