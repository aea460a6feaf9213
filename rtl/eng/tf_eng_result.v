// Result buffers of the engine, with the hard decisions and a-posteriori LLRs
// in two copies of eight banks, one bank per sub-block. A bank takes up to two
// results per cycle, one at an even and one at an odd address. Its hard
// decisions are 64-bit natural words split by position parity over two
// macros, each with its own one-bit read-modify-write that compares the new
// bit with the old one. A natural read ORs the masked words of every bank.
module tf_eng_result (
    input clk,
    input rst_n,

    // write side
    input              result_copy,
    input              result_clear,
    input      [ 10:0] result_length,
    input      [ 15:0] result_valid,
    input      [175:0] result_address,
    input      [ 15:0] result_hard,
    input      [127:0] result_llr,
    output             result_idle,
    output reg         result_changed,

    // CRC scan
    input         crc_read,
    input         crc_copy,
    input  [ 9:0] crc_chunk,
    output [15:0] crc_data,

    // tf_out reads
    input          read_copy,
    input          read_enable,
    input  [  7:0] read_hard_address,
    output [ 63:0] read_hard_data,
    input  [  9:0] read_llr_address,
    output [127:0] read_llr_data
);

  `include "tf_defs.vh"

  // bank bases, b * M
  reg  [TF_POSITION_WIDTH-1:0] result_base                                   [0:TF_MAP_UNITS-1];
  wire [TF_POSITION_WIDTH-1:0] result_length_1 = {3'd0, result_length};
  wire [TF_POSITION_WIDTH-1:0] result_length_2 = {2'd0, result_length, 1'b0};
  wire [TF_POSITION_WIDTH-1:0] result_length_4 = {1'd0, result_length, 2'b0};
  wire [TF_POSITION_WIDTH-1:0] result_length_8 = {result_length, 3'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_base[0] <= {TF_POSITION_WIDTH{1'b0}};
      result_base[1] <= {TF_POSITION_WIDTH{1'b0}};
      result_base[2] <= {TF_POSITION_WIDTH{1'b0}};
      result_base[3] <= {TF_POSITION_WIDTH{1'b0}};
      result_base[4] <= {TF_POSITION_WIDTH{1'b0}};
      result_base[5] <= {TF_POSITION_WIDTH{1'b0}};
      result_base[6] <= {TF_POSITION_WIDTH{1'b0}};
      result_base[7] <= {TF_POSITION_WIDTH{1'b0}};
    end else if (result_clear) begin
      result_base[0] <= {TF_POSITION_WIDTH{1'b0}};
      result_base[1] <= result_length_1;
      result_base[2] <= result_length_2;
      result_base[3] <= result_length_2 + result_length_1;
      result_base[4] <= result_length_4;
      result_base[5] <= result_length_4 + result_length_1;
      result_base[6] <= result_length_4 + result_length_2;
      result_base[7] <= result_length_8 - result_length_1;
    end
  end

  // Bank bases of the job that wrote each copy, for the natural reads. We
  // keep them per copy because a held copy can belong to the previous job
  // while the next one writes the other copy with another M.
  localparam BASES_WIDTH = TF_MAP_UNITS * TF_POSITION_WIDTH;

  wire [BASES_WIDTH-1:0] result_bases_next = {
    result_length_8 - result_length_1,
    result_length_4 + result_length_2,
    result_length_4 + result_length_1,
    result_length_4,
    result_length_2 + result_length_1,
    result_length_2,
    result_length_1,
    {TF_POSITION_WIDTH{1'b0}}
  };
  reg [BASES_WIDTH-1:0] copy_bases[0:1];
  reg [TF_POSITION_WIDTH-1:0] copy_total[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_bases[0] <= {BASES_WIDTH{1'b0}};
      copy_bases[1] <= {BASES_WIDTH{1'b0}};
      copy_total[0] <= {TF_POSITION_WIDTH{1'b0}};
      copy_total[1] <= {TF_POSITION_WIDTH{1'b0}};
    end else if (result_clear) begin
      copy_bases[result_copy] <= result_bases_next;
      copy_total[result_copy] <= result_length_8;
    end
  end

  // A sub-block of at most 1,120 bits overlaps at most 19 natural words. A
  // word is kept as its even and its odd positions, 32 bits each.
  localparam WORD_WIDTH = 64;
  localparam WORD_SHIFT = 6;
  localparam HALF_WIDTH = WORD_WIDTH / 2;
  localparam HALF_SHIFT = WORD_SHIFT - 1;
  localparam BANK_WORDS = 19;
  localparam BANK_ADDR_WIDTH = 5;
  localparam CHUNK_WIDTH = 16;
  localparam CHUNK_SHIFT = 4;
  localparam LANE_WIDTH = WORD_SHIFT - CHUNK_SHIFT;
  localparam CRC_EDGE_WIDTH = CHUNK_SHIFT + 1;
  localparam READ_EDGE_WIDTH = WORD_SHIFT + 1;
  localparam [CRC_EDGE_WIDTH-1:0] CRC_EDGE_END = CHUNK_WIDTH;
  localparam [READ_EDGE_WIDTH-1:0] READ_EDGE_END = WORD_WIDTH;
  localparam RESULT_LANES = 2 * TF_MAP_UNITS;
  localparam LLR_HALF_DEPTH = TF_SUBBLOCK_MAX / 2;
  localparam LLR_HALF_ADDR_WIDTH = TF_SUBBLOCK_ADDR_WIDTH - 1;

  // Positions by parity. Entry 2b + r of the s1 registers is the write of
  // bank b at an even (r = 0) or odd (r = 1) natural position. Lane h of the
  // bank has address parity h, so for an odd base b * M the lanes swap.
  reg [RESULT_LANES-1:0] result_valid_s1;
  reg [RESULT_LANES-1:0] result_hard_s1;
  reg [TF_POSITION_WIDTH-1:0] result_position_s1[0:RESULT_LANES-1];
  reg result_copy_s1;
  wire [RESULT_LANES-1:0] result_lane_valid;
  wire [RESULT_LANES-1:0] result_lane_hard;
  wire [TF_SUBBLOCK_ADDR_WIDTH-1:0] result_lane_address[0:RESULT_LANES-1];

  genvar bank;
  genvar parity;
  generate
    for (bank = 0; bank < TF_MAP_UNITS; bank = bank + 1) begin : g_lane
      wire swap = result_base[bank][0];

      for (parity = 0; parity < 2; parity = parity + 1) begin : g_parity
        localparam STRAIGHT = 2 * bank + parity;
        localparam CROSSED = 2 * bank + 1 - parity;

        assign result_lane_valid[STRAIGHT] = swap ? result_valid[CROSSED] : result_valid[STRAIGHT];
        assign result_lane_hard[STRAIGHT] = swap ? result_hard[CROSSED] : result_hard[STRAIGHT];
        assign result_lane_address[STRAIGHT] = swap ?
            result_address[TF_SUBBLOCK_ADDR_WIDTH*CROSSED+:TF_SUBBLOCK_ADDR_WIDTH] :
            result_address[TF_SUBBLOCK_ADDR_WIDTH*STRAIGHT+:TF_SUBBLOCK_ADDR_WIDTH];
      end
    end
  endgenerate

  integer position_lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_s1 <= {RESULT_LANES{1'b0}};
      result_copy_s1  <= 1'b0;
    end else begin
      result_valid_s1 <= result_lane_valid;
      result_copy_s1  <= result_copy;
    end
  end

  always @(posedge clk) begin
    result_hard_s1 <= result_lane_hard;
    for (position_lane = 0; position_lane < RESULT_LANES; position_lane = position_lane + 1) begin
      result_position_s1[position_lane] <= result_base[position_lane/2] +
          {3'd0, result_lane_address[position_lane]};
    end
  end

  // read-modify-write stage
  reg  [RESULT_LANES-1:0] result_valid_s2;
  reg                     result_copy_s2;
  wire [RESULT_LANES-1:0] result_flip_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_s2 <= {RESULT_LANES{1'b0}};
      result_copy_s2  <= 1'b0;
    end else begin
      result_valid_s2 <= result_valid_s1;
      result_copy_s2  <= result_copy_s1;
    end
  end

  // stability, one cycle after the write
  reg result_flip_s3;
  reg result_busy_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_flip_s3 <= 1'b0;
      result_busy_s3 <= 1'b0;
      result_changed <= 1'b0;
    end else begin
      result_flip_s3 <= |result_flip_s2;
      result_busy_s3 <= |result_valid_s2;
      if (result_clear) begin
        result_changed <= 1'b0;
      end else if (result_flip_s3) begin
        result_changed <= 1'b1;
      end
    end
  end

  assign result_idle = !(|result_valid) && !(|result_valid_s1) && !(|result_valid_s2) &&
      !result_busy_s3;

  // natural read requests, before the RAM
  wire [BANK_ADDR_WIDTH-1:0] crc_word = crc_chunk[LANE_WIDTH+:BANK_ADDR_WIDTH];
  wire [TF_POSITION_WIDTH-1:0] crc_first = {crc_chunk, {CHUNK_SHIFT{1'b0}}};
  wire [TF_POSITION_WIDTH-1:0] read_first = {read_hard_address, {WORD_SHIFT{1'b0}}};
  reg [LANE_WIDTH-1:0] crc_lane_s1;
  reg crc_copy_s1;
  reg read_copy_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_lane_s1  <= {LANE_WIDTH{1'b0}};
      crc_copy_s1  <= 1'b0;
      read_copy_s1 <= 1'b0;
    end else begin
      if (crc_read) begin
        crc_lane_s1 <= crc_chunk[LANE_WIDTH-1:0];
        crc_copy_s1 <= crc_copy;
      end
      if (read_enable) begin
        read_copy_s1 <= read_copy;
      end
    end
  end

  // hard-decision banks
  wire [CHUNK_WIDTH-1:0] crc_part [0:TF_MAP_UNITS-1];
  wire [ WORD_WIDTH-1:0] read_part[0:TF_MAP_UNITS-1];

  generate
    for (bank = 0; bank < TF_MAP_UNITS; bank = bank + 1) begin : g_hard
      wire [  BANK_ADDR_WIDTH-1:0] bank_first_word = result_base[bank][WORD_SHIFT+:BANK_ADDR_WIDTH];
      wire [TF_POSITION_WIDTH-1:0] crc_bank_first;
      wire [TF_POSITION_WIDTH-1:0] crc_bank_end;
      wire [TF_POSITION_WIDTH-1:0] read_bank_first;
      wire [TF_POSITION_WIDTH-1:0] read_bank_end;

      assign crc_bank_first  = copy_bases[crc_copy][TF_POSITION_WIDTH*bank+:TF_POSITION_WIDTH];
      assign read_bank_first = copy_bases[read_copy][TF_POSITION_WIDTH*bank+:TF_POSITION_WIDTH];
      if (bank == TF_MAP_UNITS - 1) begin : g_last
        assign crc_bank_end  = copy_total[crc_copy];
        assign read_bank_end = copy_total[read_copy];
      end else begin : g_inner
        assign crc_bank_end = copy_bases[crc_copy][TF_POSITION_WIDTH*(bank+1)+:TF_POSITION_WIDTH];
        assign read_bank_end = copy_bases[read_copy][TF_POSITION_WIDTH*(bank+1)+:TF_POSITION_WIDTH];
      end

      // natural reads in the bank
      wire [TF_POSITION_WIDTH:0] crc_low = {1'b0, crc_bank_first} - {1'b0, crc_first};
      wire [TF_POSITION_WIDTH:0] crc_high = {1'b0, crc_bank_end} - {1'b0, crc_first};
      wire crc_hit = (crc_first < crc_bank_end) && (crc_bank_first < crc_first + CHUNK_WIDTH);
      wire [BANK_ADDR_WIDTH-1:0] crc_offset =
          crc_word - crc_bank_first[WORD_SHIFT+:BANK_ADDR_WIDTH];
      wire [TF_POSITION_WIDTH:0] read_low = {1'b0, read_bank_first} - {1'b0, read_first};
      wire [TF_POSITION_WIDTH:0] read_high = {1'b0, read_bank_end} - {1'b0, read_first};
      wire read_hit = (read_first < read_bank_end) && (read_bank_first < read_first + WORD_WIDTH);
      wire [BANK_ADDR_WIDTH-1:0] read_offset =
          read_hard_address[BANK_ADDR_WIDTH-1:0] - read_bank_first[WORD_SHIFT+:BANK_ADDR_WIDTH];

      // Edges of the bits of this bank in the chunk or word, clipped to
      // 0 ... width. Only the edges are registered, and the masks are formed
      // beside the RAM read.
      wire [CRC_EDGE_WIDTH-1:0] crc_from = crc_low[TF_POSITION_WIDTH] ? {CRC_EDGE_WIDTH{1'b0}} :
          (crc_low >= CHUNK_WIDTH) ? CRC_EDGE_END : crc_low[CRC_EDGE_WIDTH-1:0];
      wire [CRC_EDGE_WIDTH-1:0] crc_to = crc_high[TF_POSITION_WIDTH] ? {CRC_EDGE_WIDTH{1'b0}} :
          (crc_high >= CHUNK_WIDTH) ? CRC_EDGE_END : crc_high[CRC_EDGE_WIDTH-1:0];
      wire [READ_EDGE_WIDTH-1:0] read_from = read_low[TF_POSITION_WIDTH] ?
          {READ_EDGE_WIDTH{1'b0}} : (read_low >= WORD_WIDTH) ? READ_EDGE_END :
          read_low[READ_EDGE_WIDTH-1:0];
      wire [READ_EDGE_WIDTH-1:0] read_to = read_high[TF_POSITION_WIDTH] ?
          {READ_EDGE_WIDTH{1'b0}} : (read_high >= WORD_WIDTH) ? READ_EDGE_END :
          read_high[READ_EDGE_WIDTH-1:0];
      reg [CRC_EDGE_WIDTH-1:0] crc_from_s1;
      reg [CRC_EDGE_WIDTH-1:0] crc_to_s1;
      reg [READ_EDGE_WIDTH-1:0] read_from_s1;
      reg [READ_EDGE_WIDTH-1:0] read_to_s1;

      always @(posedge clk) begin
        if (crc_read) begin
          crc_from_s1 <= crc_hit ? crc_from : CRC_EDGE_END;
          crc_to_s1   <= crc_to;
        end
        if (read_enable) begin
          read_from_s1 <= read_hit ? read_from : READ_EDGE_END;
          read_to_s1   <= read_to;
        end
      end

      wire [CHUNK_WIDTH-1:0] crc_mask_s1 = ({CHUNK_WIDTH{1'b1}} << crc_from_s1) &
          ~({CHUNK_WIDTH{1'b1}} << crc_to_s1);
      wire [WORD_WIDTH-1:0] read_mask_s1 = ({WORD_WIDTH{1'b1}} << read_from_s1) &
          ~({WORD_WIDTH{1'b1}} << read_to_s1);

      // read data of the two copies, halves [copy][parity]
      wire [HALF_WIDTH-1:0] half_data[0:1][0:1];
      wire [WORD_WIDTH-1:0] copy_data[0:1];

      for (parity = 0; parity < 2; parity = parity + 1) begin : g_parity
        localparam ENTRY = 2 * bank + parity;

        // Word index in the bank. The difference of the low address bits is
        // exact because a bank spans fewer than 32 words.
        wire [HALF_SHIFT-1:0] write_bit_s1 = result_position_s1[ENTRY][WORD_SHIFT-1:1];
        wire [BANK_ADDR_WIDTH-1:0] write_index_s1 =
            result_position_s1[ENTRY][WORD_SHIFT+:BANK_ADDR_WIDTH] - bank_first_word;
        reg [BANK_ADDR_WIDTH-1:0] write_index_s2;
        reg [HALF_SHIFT-1:0] write_bit_s2;
        reg write_hard_s2;

        // We forward a write in flight to the same word rather than read it,
        // because the RAM gives X for a read of the address it writes.
        wire write_forward_s1 = result_valid_s2[ENTRY] && (result_copy_s2 == result_copy_s1) &&
            (write_index_s2 == write_index_s1);
        wire write_read_s1 = result_valid_s1[ENTRY] && !write_forward_s1;
        reg write_forward_s2;
        reg [HALF_WIDTH-1:0] write_forward_half;
        wire [HALF_WIDTH-1:0] write_half_s2;

        genvar copy;
        for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
          wire rmw_read = write_read_s1 && (result_copy_s1 == copy);
          wire crc_use = crc_read && crc_hit && (crc_copy == copy);
          wire read_use = read_enable && read_hit && (read_copy == copy);
          wire [BANK_ADDR_WIDTH-1:0] read_address = rmw_read ? write_index_s1 :
              crc_use ? crc_offset : read_offset;

          // Every half is forced onto a macro although it is below the size
          // threshold of the wrapper, because flops would hold 608 bits each.
          tf_ram_1r1w #(
              .WIDTH      (HALF_WIDTH),
              .DEPTH      (BANK_WORDS),
              .ADDR_WIDTH (BANK_ADDR_WIDTH),
              .FORCE_MACRO(1)
          ) u_hard (
              .clk          (clk),
              .rst_n        (rst_n),
              .write_enable (result_valid_s2[ENTRY] && (result_copy_s2 == copy)),
              .write_address(write_index_s2),
              .write_data   (write_half_s2),
              .read_enable  (rmw_read || crc_use || read_use),
              .read_address (read_address),
              .read_data    (half_data[copy][parity])
          );
        end

        // merge of the new bit
        always @(posedge clk) begin
          write_index_s2 <= write_index_s1;
          write_bit_s2 <= write_bit_s1;
          write_hard_s2 <= result_hard_s1[ENTRY];
          write_forward_s2 <= write_forward_s1;
          write_forward_half <= write_half_s2;
        end

        wire [HALF_WIDTH-1:0] write_old_s2 = write_forward_s2 ? write_forward_half :
            half_data[result_copy_s2][parity];
        wire [HALF_WIDTH-1:0] write_select_s2 = {{(HALF_WIDTH - 1) {1'b0}}, 1'b1} << write_bit_s2;

        assign write_half_s2 = (write_old_s2 & ~write_select_s2) |
            (write_select_s2 & {HALF_WIDTH{write_hard_s2}});
        assign result_flip_s2[ENTRY] = result_valid_s2[ENTRY] &&
            (write_old_s2[write_bit_s2] != write_hard_s2);
      end

      // natural words, even positions on the even bits
      genvar bit_pair;
      for (bit_pair = 0; bit_pair < HALF_WIDTH; bit_pair = bit_pair + 1) begin : g_word
        assign copy_data[0][2*bit_pair]   = half_data[0][0][bit_pair];
        assign copy_data[0][2*bit_pair+1] = half_data[0][1][bit_pair];
        assign copy_data[1][2*bit_pair]   = half_data[1][0][bit_pair];
        assign copy_data[1][2*bit_pair+1] = half_data[1][1][bit_pair];
      end

      // gathered reads
      wire [WORD_WIDTH-1:0] crc_source = copy_data[crc_copy_s1];
      assign crc_part[bank]  = crc_source[CHUNK_WIDTH*crc_lane_s1+:CHUNK_WIDTH] & crc_mask_s1;
      assign read_part[bank] = copy_data[read_copy_s1] & read_mask_s1;
    end
  endgenerate

  assign crc_data = crc_part[0] | crc_part[1] | crc_part[2] | crc_part[3] |
      crc_part[4] | crc_part[5] | crc_part[6] | crc_part[7];
  assign read_hard_data = read_part[0] | read_part[1] | read_part[2] | read_part[3] |
      read_part[4] | read_part[5] | read_part[6] | read_part[7];

  // LLR copies, each bank split by address parity like the result lanes. A
  // tf_out read at pair address p reads both halves, steps 2p and 2p + 1.
  generate
    for (bank = 0; bank < TF_MAP_UNITS; bank = bank + 1) begin : g_llr
      wire [TF_LLR_WIDTH-1:0] llr_read[0:1][0:1];

      for (parity = 0; parity < 2; parity = parity + 1) begin : g_parity
        localparam LANE = 2 * bank + parity;
        wire [LLR_HALF_ADDR_WIDTH-1:0] write_address =
            result_address[TF_SUBBLOCK_ADDR_WIDTH*LANE+1+:LLR_HALF_ADDR_WIDTH];

        genvar copy;
        for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
          wire llr_write = result_valid[LANE] && (result_copy == copy);
          wire llr_read_on = read_enable && (read_copy == copy);
          wire [LLR_HALF_ADDR_WIDTH-1:0] llr_address = llr_write ? write_address : read_llr_address;

          tf_ram_1rw #(
              .WIDTH     (TF_LLR_WIDTH),
              .DEPTH     (LLR_HALF_DEPTH),
              .ADDR_WIDTH(LLR_HALF_ADDR_WIDTH)
          ) u_llr (
              .clk         (clk),
              .rst_n       (rst_n),
              .enable      (llr_write || llr_read_on),
              .write_enable(llr_write),
              .address     (llr_address),
              .write_data  (result_llr[TF_LLR_WIDTH*LANE+:TF_LLR_WIDTH]),
              .read_data   (llr_read[copy][parity])
          );
        end

        assign read_llr_data[TF_MAP_UNITS*TF_LLR_WIDTH*parity+TF_LLR_WIDTH*bank+:TF_LLR_WIDTH] =
            llr_read[read_copy_s1][parity];
      end
    end
  endgenerate

endmodule
