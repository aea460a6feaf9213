// Read port sharing, write order and write positions of the tf_eng_result banks
module tf_eng_result_chk (
    input         clk,
    input         rst_n,
    input         result_clear,
    input         result_copy,
    input [ 15:0] result_valid,
    input [175:0] result_address,
    input [ 15:0] result_valid_s1,
    input         result_copy_s1,
    input [111:0] result_base,
    input [223:0] result_position_s1,
    input         crc_read,
    input         crc_copy,
    input         read_enable,
    input         read_copy
);

  // one read port per bank RAM of a copy
  a_crc_not_on_written_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (crc_read && |result_valid_s1) |-> (crc_copy != result_copy_s1))
  else $error("tf_eng_result: CRC read of the copy being written");

  a_read_not_on_written_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_enable && |result_valid_s1) |-> (read_copy != result_copy_s1))
  else $error("tf_eng_result: tf_out read of the copy being written");

  // the LLR RAMs are single-port and written on arrival
  a_llr_read_not_on_written_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_enable && |result_valid) |-> (read_copy != result_copy))
  else $error("tf_eng_result: tf_out LLR read of the copy being written");

  a_crc_and_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (crc_read && read_enable) |-> (crc_copy != read_copy))
  else $error("tf_eng_result: CRC and tf_out read the same copy");

  // A result write takes its bank base from the last result_clear, so no
  // write may come before the first clear after reset. The mutant proof
  // M022 assumes this.
  reg cleared;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared <= 1'b0;
    end else if (result_clear) begin
      cleared <= 1'b1;
    end
  end

  a_write_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (|result_valid) |-> cleared)
  else $error("tf_eng_result: result write before the first result_clear");

  // The lane swap of an odd bank base and the position adders read the
  // bases, so the bases must not change under a write of the first stages.
  a_clear_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_clear |-> !(|result_valid) && !(|result_valid_s1))
  else $error("tf_eng_result: result_clear with result writes in flight");

  genvar bank;
  genvar half;
  generate
    for (bank = 0; bank < 8; bank = bank + 1) begin : g_bank
      wire [13:0] base = result_base[14*bank+:14];

      for (half = 0; half < 2; half = half + 1) begin : g_half
        wire [13:0] position = result_position_s1[14*(2*bank+half)+:14];

        // lane 2b + h carries the bank-local addresses of parity h
        a_lane_parity :
        assert property (@(posedge clk) disable iff (!rst_n)
            result_valid[2*bank+half] |-> (result_address[11*(2*bank+half)] == half))
        else
          $error(
              "tf_eng_result: lane %0d write at address %0d of the other parity",
              2 * bank + half,
              result_address[11*(2*bank+half)+:11]
          );

        // The word index of a write is the difference of five address bits.
        // It is right only for a position inside the bank's sub-block
        // (base[1] is M). Entry 2b + r holds natural positions of parity r.
        a_write_in_sub_block :
        assert property (@(posedge clk) disable iff (!rst_n)
            result_valid_s1[2*bank+half] |-> (position >= base) &&
            (position < base + result_base[27:14]) && (position[0] == half))
        else
          $error(
              "tf_eng_result: bank %0d write at %0d outside its sub-block or half", bank, position
          );
      end
    end
  endgenerate

endmodule

bind tf_eng_result tf_eng_result_chk u_tf_eng_result_chk (
    .clk(clk),
    .rst_n(rst_n),
    .result_clear(result_clear),
    .result_copy(result_copy),
    .result_valid(result_valid),
    .result_address(result_address),
    .result_valid_s1(result_valid_s1),
    .result_copy_s1(result_copy_s1),
    .result_base({
      result_base[7],
      result_base[6],
      result_base[5],
      result_base[4],
      result_base[3],
      result_base[2],
      result_base[1],
      result_base[0]
    }),
    .result_position_s1({
      result_position_s1[15],
      result_position_s1[14],
      result_position_s1[13],
      result_position_s1[12],
      result_position_s1[11],
      result_position_s1[10],
      result_position_s1[9],
      result_position_s1[8],
      result_position_s1[7],
      result_position_s1[6],
      result_position_s1[5],
      result_position_s1[4],
      result_position_s1[3],
      result_position_s1[2],
      result_position_s1[1],
      result_position_s1[0]
    }),
    .crc_read(crc_read),
    .crc_copy(crc_copy),
    .read_enable(read_enable),
    .read_copy(read_copy)
);
