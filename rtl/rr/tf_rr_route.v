// Bank selects of one fill window. A circular-buffer window holds up to four
// words of stream 0 or up to two of each of streams 1 and 2, one row group
// apart in one column. A natural window holds 24 lanes in different words and
// no two of them share a bank, so we OR the address and byte of every lane
// that hits a bank.
module tf_rr_route (
    input                  natural,
    input      [      7:0] word_valid,
    input      [      4:0] word_column,
    input      [      5:0] word_turn,
    input      [     23:0] lane_valid,
    input      [24*14-1:0] lane_x,
    output reg [   27-1:0] bank_enable,
    output reg [ 27*7-1:0] bank_address,
    output reg [ 27*3-1:0] bank_source,
    output reg [ 27*3-1:0] bank_byte,
    output reg [  8*4-1:0] word_bank,
    output reg [ 24*4-1:0] lane_bank
);

  `include "tf_rr_place.vh"

  localparam LANES = 24;
  localparam X_WIDTH = 14;
  localparam ADDRESS_WIDTH = 7;

  // words of a circular-buffer window, row groups a to a + 3
  wire [5:0] word_turn_1 = rr_place_next_turn(word_turn);
  wire [5:0] word_turn_2 = rr_place_next_turn(word_turn_1);
  wire [5:0] word_turn_3 = rr_place_next_turn(word_turn_2);
  wire [3:0] word_bank_0 = rr_place_bank(word_column[2:0], word_turn[3:0]);
  wire [3:0] word_bank_1 = rr_place_bank(word_column[2:0], word_turn_1[3:0]);
  wire [3:0] word_bank_2 = rr_place_bank(word_column[2:0], word_turn_2[3:0]);
  wire [3:0] word_bank_3 = rr_place_bank(word_column[2:0], word_turn_3[3:0]);
  wire [6:0] word_address_0 = rr_place_address(word_column, word_turn[5:4]);
  wire [6:0] word_address_1 = rr_place_address(word_column, word_turn_1[5:4]);
  wire [6:0] word_address_2 = rr_place_address(word_column, word_turn_2[5:4]);
  wire [6:0] word_address_3 = rr_place_address(word_column, word_turn_3[5:4]);

  // lanes of a natural window, lane 3 n + s
  reg [5:0] lane_turn[0:LANES-1];
  reg [6:0] lane_address[0:LANES-1];
  integer lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_turn[lane] = rr_place_turn(lane_x[X_WIDTH*lane+8+:6]);
      lane_bank[4*lane+:4] = rr_place_bank(lane_x[X_WIDTH*lane+:3], lane_turn[lane][3:0]);
      lane_address[lane] = rr_place_address(lane_x[X_WIDTH*lane+:5], lane_turn[lane][5:4]);
    end

    // words 0 to 3 of stream 0, then 0 and 1 of streams 1 and 2
    word_bank = {
      word_bank_1,
      word_bank_0,
      word_bank_1,
      word_bank_0,
      word_bank_3,
      word_bank_2,
      word_bank_1,
      word_bank_0
    };
  end

  // bank selects
  integer stream;
  integer bank;
  integer position;
  integer index;
  integer slot;

  always @(*) begin
    bank_enable  = {27{1'b0}};
    bank_address = {27 * ADDRESS_WIDTH{1'b0}};
    bank_source  = {27 * 3{1'b0}};
    bank_byte    = {27 * 3{1'b0}};
    index        = 0;
    slot         = 0;
    position     = 0;
    for (stream = 0; stream < 3; stream = stream + 1) begin
      for (bank = 0; bank < 9; bank = bank + 1) begin
        index = 9 * stream + bank;
        slot  = (stream == 0) ? 0 : 2 * stream + 2;
        if (natural) begin
          for (position = 0; position < 8; position = position + 1) begin
            if (lane_valid[3*position+stream] && lane_bank[4*(3*position+stream)+:4] == bank[3:0])
            begin
              bank_enable[index] = 1'b1;
              bank_address[ADDRESS_WIDTH*index+:ADDRESS_WIDTH] =
                  bank_address[ADDRESS_WIDTH*index+:ADDRESS_WIDTH] |
                  lane_address[3*position+stream];
              bank_source[3*index+:3] = bank_source[3*index+:3] | position[2:0];
              bank_byte[3*index+:3] = bank_byte[3*index+:3] |
                  lane_x[X_WIDTH*(3*position+stream)+5+:3];
            end
          end
        end else if (stream == 0 && word_valid[3] && word_bank_3 == bank[3:0]) begin
          bank_enable[index] = 1'b1;
          bank_address[ADDRESS_WIDTH*index+:ADDRESS_WIDTH] = word_address_3;
          bank_source[3*index+:3] = 3'd3;
        end else if (stream == 0 && word_valid[2] && word_bank_2 == bank[3:0]) begin
          bank_enable[index] = 1'b1;
          bank_address[ADDRESS_WIDTH*index+:ADDRESS_WIDTH] = word_address_2;
          bank_source[3*index+:3] = 3'd2;
        end else if (word_valid[slot+1] && word_bank_1 == bank[3:0]) begin
          bank_enable[index] = 1'b1;
          bank_address[ADDRESS_WIDTH*index+:ADDRESS_WIDTH] = word_address_1;
          bank_source[3*index+:3] = 3'd1;
        end else if (word_valid[slot] && word_bank_0 == bank[3:0]) begin
          bank_enable[index] = 1'b1;
          bank_address[ADDRESS_WIDTH*index+:ADDRESS_WIDTH] = word_address_0;
        end
      end
    end
  end

endmodule
