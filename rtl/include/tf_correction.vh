// Max* correction offset, included after tf_defs.vh

function [3:0] correction_offset;
  input [1:0] offset_mode;
  input [5:0] offset_distance;
  case (offset_mode)
    TF_CORR_MAXLOG:   correction_offset = 4'd0;
    TF_CORR_CONSTANT: correction_offset = (offset_distance <= 6'd24) ? 4'd8 : 4'd0;
    default: begin
      if (offset_distance <= 6'd22) begin
        correction_offset = 4'd10 - offset_distance[5:2] - {2'b00, offset_distance[5:4]};
      end else if (offset_distance <= 6'd57) begin
        correction_offset = 4'd4 - {2'b00, offset_distance[5:4]};
      end else begin
        correction_offset = 4'd0;
      end
    end
  endcase
endfunction
