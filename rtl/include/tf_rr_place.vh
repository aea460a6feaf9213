// Soft buffer word placement

// Row group a = 9 t + u of column c = 8 q + p is placed in bank (p - u) mod 9
// of its stream at address {q, t, p}.

// row group to {t, u}
function [5:0] rr_place_turn;
  input [5:0] place_group;
  case (place_group)
    6'd0: rr_place_turn = {2'd0, 4'd0};
    6'd1: rr_place_turn = {2'd0, 4'd1};
    6'd2: rr_place_turn = {2'd0, 4'd2};
    6'd3: rr_place_turn = {2'd0, 4'd3};
    6'd4: rr_place_turn = {2'd0, 4'd4};
    6'd5: rr_place_turn = {2'd0, 4'd5};
    6'd6: rr_place_turn = {2'd0, 4'd6};
    6'd7: rr_place_turn = {2'd0, 4'd7};
    6'd8: rr_place_turn = {2'd0, 4'd8};
    6'd9: rr_place_turn = {2'd1, 4'd0};
    6'd10: rr_place_turn = {2'd1, 4'd1};
    6'd11: rr_place_turn = {2'd1, 4'd2};
    6'd12: rr_place_turn = {2'd1, 4'd3};
    6'd13: rr_place_turn = {2'd1, 4'd4};
    6'd14: rr_place_turn = {2'd1, 4'd5};
    6'd15: rr_place_turn = {2'd1, 4'd6};
    6'd16: rr_place_turn = {2'd1, 4'd7};
    6'd17: rr_place_turn = {2'd1, 4'd8};
    6'd18: rr_place_turn = {2'd2, 4'd0};
    6'd19: rr_place_turn = {2'd2, 4'd1};
    6'd20: rr_place_turn = {2'd2, 4'd2};
    6'd21: rr_place_turn = {2'd2, 4'd3};
    6'd22: rr_place_turn = {2'd2, 4'd4};
    6'd23: rr_place_turn = {2'd2, 4'd5};
    6'd24: rr_place_turn = {2'd2, 4'd6};
    6'd25: rr_place_turn = {2'd2, 4'd7};
    6'd26: rr_place_turn = {2'd2, 4'd8};
    6'd27: rr_place_turn = {2'd3, 4'd0};
    6'd28: rr_place_turn = {2'd3, 4'd1};
    6'd29: rr_place_turn = {2'd3, 4'd2};
    6'd30: rr_place_turn = {2'd3, 4'd3};
    6'd31: rr_place_turn = {2'd3, 4'd4};
    6'd32: rr_place_turn = {2'd3, 4'd5};
    6'd33: rr_place_turn = {2'd3, 4'd6};
    6'd34: rr_place_turn = {2'd3, 4'd7};
    6'd35: rr_place_turn = {2'd3, 4'd8};
    default: rr_place_turn = {2'd0, 4'd0};
  endcase
endfunction

// {t, u} of the next row group
function [5:0] rr_place_next_turn;
  input [5:0] place_turn;
  rr_place_next_turn = (place_turn[3:0] == 4'd8) ? {place_turn[5:4] + 2'd1, 4'd0} :
      {place_turn[5:4], place_turn[3:0] + 4'd1};
endfunction

// bank of column p within its stream, (p - u) mod 9
function [3:0] rr_place_bank;
  input [2:0] place_column;
  input [3:0] place_u;
  reg [4:0] difference;
  begin
    difference = {2'b00, place_column} - {1'b0, place_u};
    rr_place_bank = difference[4] ? difference[3:0] + 4'd9 : difference[3:0];
  end
endfunction

// column p that bank b of the stream serves, (b + u) mod 9 (8 for none)
function [3:0] rr_place_column;
  input [3:0] place_bank;
  input [3:0] place_u;
  reg [4:0] sum;
  begin
    sum = {1'b0, place_bank} + {1'b0, place_u};
    rr_place_column = (sum >= 5'd9) ? sum[3:0] - 4'd9 : sum[3:0];
  end
endfunction

function [6:0] rr_place_address;
  input [4:0] place_column;
  input [1:0] place_t;
  rr_place_address = {place_column[4:3], place_t, place_column[2:0]};
endfunction
