// Descriptor rules, failures complete BAD_DESCRIPTOR
module tf_qm_check (
    // addresses and the tag are passed on unchecked apart from their unused bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  [511:0] desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output         bad
);

  `include "tf_defs.vh"

  function [4:0] digit_sum_3;
    input [18:0] value;
    integer digit;
    begin
      digit_sum_3 = {4'd0, value[18]};
      for (digit = 0; digit < 9; digit = digit + 1) begin
        digit_sum_3 = digit_sum_3 + {3'd0, value[2*digit+:2]};
      end
    end
  endfunction

  function [6:0] digit_sum_5;
    input [18:0] value;
    integer digit;
    begin
      digit_sum_5 = {4'd0, value[18:16]};
      for (digit = 0; digit < 4; digit = digit + 1) begin
        digit_sum_5 = digit_sum_5 + {3'd0, value[4*digit+:4]};
      end
    end
  endfunction

  // descriptor fields
  wire [31:0] word0 = desc[31:0];
  wire [31:0] word1 = desc[63:32];
  wire [31:0] word2 = desc[95:64];
  wire [31:0] word3 = desc[127:96];
  wire [31:0] word4 = desc[159:128];
  wire [31:0] word14 = desc[479:448];
  wire [31:0] word15 = desc[511:480];

  wire [1:0] op = word0[TF_D0_OP_LSB+:TF_D0_OP_WIDTH];
  wire interleaver = word0[TF_D0_ILV_BIT];
  wire [1:0] format = word0[TF_D0_FORMAT_LSB+:TF_D0_FORMAT_WIDTH];
  wire [2:0] modulation = word0[TF_D0_MOD_LSB+:TF_D0_MOD_WIDTH];
  wire [1:0] harq = word0[TF_D0_HARQ_LSB+:TF_D0_HARQ_WIDTH];
  wire [13:0] k = word1[13:0];
  wire [13:0] filler = word1[TF_D1_FILLER_LSB+:14];
  wire [19:0] e = word2[TF_E_WIDTH-1:0];
  wire [14:0] k0 = word3[TF_K0_WIDTH-1:0];
  wire [13:0] f1 = word4[13:0];
  wire [13:0] f2 = word4[TF_QPP_F2_LSB+:14];

  // codes and unused bits
  wire codes_bad = (op == 2'd3) || (format == 2'd3) || (harq == 2'd3);

  wire address_bits_bad = (|desc[32*TF_DW_IN_LO+:5]) || (|desc[32*TF_DW_IN_HI+8+:24]) ||
      (|desc[32*TF_DW_OUT_LO+:5]) || (|desc[32*TF_DW_OUT_HI+8+:24]) ||
      (|desc[32*TF_DW_LLR_LO+:5]) || (|desc[32*TF_DW_LLR_HI+8+:24]) ||
      (|desc[32*TF_DW_TABLE_LO+:5]) || (|desc[32*TF_DW_TABLE_HI+8+:24]);

  wire unused_bad = word0[7] || (|word0[31:20]) || (|word1[15:14]) || (|word1[31:30]) ||
      (|word2[31:20]) || (|word3[31:15]) || (|word4[15:14]) || (|word4[31:30]) ||
      address_bits_bad || (|word14[4:0]) || (|word14[31:24]) || (|word15[4:0]) ||
      (|word15[31:24]);

  // block length and filler
  wire k_bad = (k[2:0] != 3'd0) || (k < TF_K_MIN[13:0]) || (k > TF_K_MAX[13:0]) || (filler >= k);

  // circular buffer, Ncb = 96 ceil((K + 4) / 32)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [14:0] k_rounded = {1'b0, k} + 15'd35;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [9:0] rows = k_rounded[14:5];
  wire [16:0] ncb = {1'b0, rows, 6'd0} + {2'b0, rows, 5'd0};
  // An encode job reads its output from the circular buffer whatever its
  // format, so E and k0 are checked for it as for format 0.
  wire circular_bad = ((format == TF_FORMAT_CIRCULAR) || (op == TF_OP_ENCODE)) &&
      ((e == 20'd0) || ({2'b0, k0} >= ncb));

  // QPP coefficients
  wire qpp_bad = (interleaver == TF_ILV_QPP) && (!f1[0] || f2[0] || (f1 >= k) || (f2 >= k));

  // symbol input, E a multiple of twice the bits per dimension
  wire [18:0] pairs = e[19:1];
  wire [4:0] sum3_first = digit_sum_3(pairs);
  wire [2:0] sum3_second = {1'b0, sum3_first[1:0]} + {1'b0, sum3_first[3:2]} +
      {2'b0, sum3_first[4]};
  wire pairs_by_3 = (sum3_second == 3'd0) || (sum3_second == 3'd3) || (sum3_second == 3'd6);
  wire [6:0] sum5_first = digit_sum_5(pairs);
  wire [4:0] sum5_second = sum5_first[3:0] + {2'b0, sum5_first[6:4]};
  wire pairs_by_5 = (sum5_second == 5'd0) || (sum5_second == 5'd5) ||
      (sum5_second == 5'd10) || (sum5_second == 5'd15);

  reg symbols_multiple;
  always @(*) begin
    case (modulation)
      3'd0: symbols_multiple = 1'b1;
      3'd1: symbols_multiple = !pairs[0];
      3'd2: symbols_multiple = pairs_by_3;
      3'd3: symbols_multiple = (pairs[1:0] == 2'd0);
      3'd4: symbols_multiple = pairs_by_5;
      default: symbols_multiple = 1'b0;
    endcase
  end

  // Modulations above 1024-QAM are refused for symbol input because the
  // demapper has no levels for them.
  wire symbols_bad = (format == TF_FORMAT_SYMBOLS) &&
      (e[0] || !symbols_multiple || ((op == TF_OP_DEMAP) && (harq != TF_HARQ_NONE)));

  // HARQ and encoder
  wire combine_bad = (harq == TF_HARQ_COMBINE) && (word14[23:5] == word15[23:5]);
  wire encode_bad = (op == TF_OP_ENCODE) && (format == TF_FORMAT_SYMBOLS);
  wire demap_bad = (op == TF_OP_DEMAP) && (format != TF_FORMAT_SYMBOLS);

  assign bad = codes_bad || unused_bad || k_bad || circular_bad || qpp_bad || symbols_bad ||
      combine_bad || encode_bad || demap_bad;

endmodule
