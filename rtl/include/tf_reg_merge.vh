// Byte strobe merge of register writes

// The narrow helpers keep their field of the word, so some bits of their
// arguments are never read.
/* verilator lint_off UNUSEDSIGNAL */
function [31:0] merge;
  input [31:0] old_value;
  input [31:0] new_value;
  input [3:0] strobe;
  integer byte_index;
  begin
    merge = old_value;
    for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
      merge[8*byte_index+:8] = strobe[byte_index] ? new_value[8*byte_index+:8] :
          old_value[8*byte_index+:8];
    end
  end
endfunction

function [26:0] merge_addr;
  input [26:0] old_value;
  input [31:0] new_value;
  input [3:0] strobe;
  reg [31:0] word;
  begin
    word = merge({old_value, 5'd0}, new_value, strobe);
    merge_addr = word[31:5];
  end
endfunction

function [25:0] merge_ring_addr;
  input [25:0] old_value;
  input [31:0] new_value;
  input [3:0] strobe;
  reg [31:0] word;
  begin
    word = merge({old_value, 6'd0}, new_value, strobe);
    merge_ring_addr = word[31:6];
  end
endfunction

function [23:0] merge_low;
  input [23:0] old_value;
  input [31:0] new_value;
  input [3:0] strobe;
  reg [31:0] word;
  begin
    word = merge({8'd0, old_value}, new_value, strobe);
    merge_low = word[23:0];
  end
endfunction

function [15:0] merge_half;
  input [15:0] old_value;
  input [31:0] new_value;
  input [3:0] strobe;
  reg [31:0] word;
  begin
    word = merge({16'd0, old_value}, new_value, strobe);
    merge_half = word[15:0];
  end
endfunction

function [11:0] merge_index;
  input [11:0] old_value;
  input [31:0] new_value;
  input [3:0] strobe;
  reg [31:0] word;
  begin
    word = merge({20'd0, old_value}, new_value, strobe);
    merge_index = word[11:0];
  end
endfunction

function [7:0] merge_byte;
  input [7:0] old_value;
  input [31:0] new_value;
  input [3:0] strobe;
  begin
    merge_byte = strobe[0] ? new_value[7:0] : old_value;
  end
endfunction
/* verilator lint_on UNUSEDSIGNAL */
