// Lane to bank router of a soft buffer access. Every lane names a sub-block
// and a buffer index x, which lives in bank (x + x / 32) mod 16 at address
// x / 16. The lanes of one access never share a bank, so each bank takes the
// address of the one lane that hits it.
module tf_rr_route #(
    parameter LANES = 24
) (
    input      [   LANES-1:0] lane_valid,
    input      [ 2*LANES-1:0] lane_sub,
    input      [14*LANES-1:0] lane_x,
    output reg [ 4*LANES-1:0] lane_bank,
    output reg [      48-1:0] bank_enable,
    output reg [     480-1:0] bank_address,
    output reg [     240-1:0] bank_lane
);

  localparam BANKS = 48;
  localparam X_WIDTH = 14;
  localparam ADDRESS_WIDTH = 10;

  integer lane;
  integer bank;
  reg [3:0] route_bank[0:LANES-1];
  reg [BANKS-1:0] route_hit[0:LANES-1];

  // bank of every lane
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      route_bank[lane] = lane_x[X_WIDTH*lane+:4] + lane_x[X_WIDTH*lane+5+:4];
      lane_bank[4*lane+:4] = route_bank[lane];
      route_hit[lane] = {BANKS{1'b0}};
      if (lane_valid[lane]) begin
        route_hit[lane][{lane_sub[2*lane+:2], route_bank[lane]}] = 1'b1;
      end
    end
  end

  // one-hot select per bank
  integer hit_lane;
  always @(*) begin
    bank_enable  = {BANKS{1'b0}};
    bank_address = {BANKS * ADDRESS_WIDTH{1'b0}};
    bank_lane    = {BANKS * 5{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      for (hit_lane = 0; hit_lane < LANES; hit_lane = hit_lane + 1) begin
        if (route_hit[hit_lane][bank]) begin
          bank_enable[bank] = 1'b1;
          bank_address[ADDRESS_WIDTH*bank+:ADDRESS_WIDTH] =
              bank_address[ADDRESS_WIDTH*bank+:ADDRESS_WIDTH] |
              lane_x[X_WIDTH*hit_lane+4+:ADDRESS_WIDTH];
          bank_lane[5*bank+:5] = bank_lane[5*bank+:5] | hit_lane[4:0];
        end
      end
    end
  end

endmodule
