// Packs the rate matcher's chunks into output beats. The non-null bits of a
// chunk are compacted by their prefix counts, cut at E and gathered into
// 32-bit words and then into beats, with zeros padding the last word and
// beat. All stages advance together, and only while the beat FIFO has room
// for every beat in flight.
module tf_enc_pack (
    input clk,
    input rst_n,

    input             pack_start,
    input      [19:0] pack_length,
    input             pack_stop,
    output            pack_advance,
    output reg        pack_done,

    input        chunk_valid,
    input [15:0] chunk_bits,
    input [15:0] chunk_mask,

    output         beat_valid,
    input          beat_ready,
    output [255:0] beat_data,
    output         beat_final
);

  `include "tf_defs.vh"

  localparam CHUNK = 16;
  localparam COUNT_WIDTH = 5;
  localparam WORD_WIDTH = 32;
  localparam WORDS = TF_AXI_DATA_WIDTH / WORD_WIDTH;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_COUNT_WIDTH = 3;
  localparam [FIFO_COUNT_WIDTH-1:0] FIFO_ROOM = FIFO_DEPTH - 2;

  // prefix counts
  reg                             prefix_valid_s1;
  reg     [            CHUNK-1:0] prefix_bits_s1;
  reg     [            CHUNK-1:0] prefix_mask_s1;
  reg     [CHUNK*COUNT_WIDTH-1:0] prefix_count_s1;
  reg     [      COUNT_WIDTH-1:0] prefix_total_s1;

  // compacted bits
  reg                             compact_valid_s2;
  reg     [            CHUNK-1:0] compact_bits_s2;
  reg     [      COUNT_WIDTH-1:0] compact_total_s2;

  // word packer
  reg     [                 19:0] remaining;
  reg     [       WORD_WIDTH-1:0] word_bits;
  reg     [      COUNT_WIDTH-1:0] word_count;
  reg                             word_flush;
  reg                             word_valid_s3;
  reg                             word_last_s3;
  reg     [       WORD_WIDTH-1:0] word_data_s3;

  // beat assembly
  reg     [TF_AXI_DATA_WIDTH-1:0] beat_bits;
  reg     [                  2:0] beat_word;

  wire    [ FIFO_COUNT_WIDTH-1:0] fifo_count;
  wire                            fifo_push;
  wire                            fifo_in_ready;
  wire    [TF_AXI_DATA_WIDTH-1:0] fifo_beat;
  wire                            fifo_final;

  reg     [CHUNK*COUNT_WIDTH-1:0] running_count;
  reg     [      COUNT_WIDTH-1:0] running_total;
  reg     [            CHUNK-1:0] compact;
  reg     [      COUNT_WIDTH-1:0] take;
  reg     [            CHUNK-1:0] take_bits;
  reg     [ WORD_WIDTH+CHUNK-1:0] joined;
  reg     [      COUNT_WIDTH+1:0] joined_count;
  reg                             final_take;
  integer                         index;
  integer                         position;
  integer                         slot;

  assign pack_advance = (fifo_count <= FIFO_ROOM) && fifo_in_ready;

  // non-null bit places
  always @(*) begin
    running_total = {COUNT_WIDTH{1'b0}};
    for (position = 0; position < CHUNK; position = position + 1) begin
      running_count[COUNT_WIDTH*position+:COUNT_WIDTH] = running_total;
      running_total = running_total + {{(COUNT_WIDTH - 1) {1'b0}}, chunk_mask[position]};
    end
  end

  always @(*) begin
    for (slot = 0; slot < CHUNK; slot = slot + 1) begin
      compact[slot] = 1'b0;
      for (index = 0; index < CHUNK; index = index + 1) begin
        if (prefix_mask_s1[index] && prefix_bits_s1[index] &&
            prefix_count_s1[COUNT_WIDTH*index+:COUNT_WIDTH] == slot[COUNT_WIDTH-1:0]) begin
          compact[slot] = 1'b1;
        end
      end
    end
  end

  // bits inside E, joined
  always @(*) begin
    if ({15'd0, compact_total_s2} >= remaining) begin
      take = remaining[COUNT_WIDTH-1:0];
      final_take = compact_valid_s2 && remaining != 20'd0;
    end else begin
      take = compact_total_s2;
      final_take = 1'b0;
    end
    take_bits = compact_bits_s2 & ~({CHUNK{1'b1}} << take);
    joined = {{CHUNK{1'b0}}, word_bits} | ({{WORD_WIDTH{1'b0}}, take_bits} << word_count);
    joined_count = {2'b00, word_count} + {2'b00, take};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefix_valid_s1  <= 1'b0;
      compact_valid_s2 <= 1'b0;
      remaining        <= 20'd0;
      word_bits        <= {WORD_WIDTH{1'b0}};
      word_count       <= {COUNT_WIDTH{1'b0}};
      word_flush       <= 1'b0;
      word_valid_s3    <= 1'b0;
      word_last_s3     <= 1'b0;
      pack_done        <= 1'b0;
      beat_bits        <= {TF_AXI_DATA_WIDTH{1'b0}};
      beat_word        <= 3'd0;
    end else if (pack_start || pack_stop) begin
      prefix_valid_s1  <= 1'b0;
      compact_valid_s2 <= 1'b0;
      remaining        <= pack_length;
      word_bits        <= {WORD_WIDTH{1'b0}};
      word_count       <= {COUNT_WIDTH{1'b0}};
      word_flush       <= 1'b0;
      word_valid_s3    <= 1'b0;
      word_last_s3     <= 1'b0;
      pack_done        <= pack_stop;
      beat_bits        <= {TF_AXI_DATA_WIDTH{1'b0}};
      beat_word        <= 3'd0;
    end else if (pack_advance) begin
      prefix_valid_s1 <= chunk_valid && remaining != 20'd0;
      compact_valid_s2 <= prefix_valid_s1 && remaining != 20'd0;

      // 32-bit words, cut at E
      word_valid_s3 <= 1'b0;
      word_last_s3 <= 1'b0;
      if (word_flush) begin
        word_flush    <= 1'b0;
        word_valid_s3 <= 1'b1;
        word_last_s3  <= 1'b1;
        word_data_s3  <= word_bits;
        word_bits     <= {WORD_WIDTH{1'b0}};
        word_count    <= {COUNT_WIDTH{1'b0}};
      end else if (compact_valid_s2 && remaining != 20'd0) begin
        remaining <= remaining - {15'd0, take};
        if (joined_count >= WORD_WIDTH) begin
          word_valid_s3 <= 1'b1;
          word_data_s3  <= joined[WORD_WIDTH-1:0];
          word_bits     <= {{(WORD_WIDTH - CHUNK) {1'b0}}, joined[WORD_WIDTH+:CHUNK]};
          word_count    <= joined_count[COUNT_WIDTH-1:0];
          if (final_take) begin
            if (joined_count == WORD_WIDTH) begin
              word_last_s3 <= 1'b1;
            end else begin
              word_flush <= 1'b1;
            end
          end
        end else begin
          word_bits  <= joined[WORD_WIDTH-1:0];
          word_count <= joined_count[COUNT_WIDTH-1:0];
          if (final_take) begin
            word_valid_s3 <= 1'b1;
            word_last_s3  <= 1'b1;
            word_data_s3  <= joined[WORD_WIDTH-1:0];
          end
        end
      end

      // beats of eight words
      if (word_valid_s3) begin
        beat_bits[WORD_WIDTH*beat_word+:WORD_WIDTH] <= word_data_s3;
        beat_word <= beat_word + 3'd1;
        if (fifo_push) begin
          beat_bits <= {TF_AXI_DATA_WIDTH{1'b0}};
          beat_word <= 3'd0;
        end
      end
      if (word_valid_s3 && word_last_s3) begin
        pack_done <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pack_advance) begin
      prefix_bits_s1   <= chunk_bits;
      prefix_mask_s1   <= chunk_mask;
      prefix_count_s1  <= running_count;
      prefix_total_s1  <= running_total;
      compact_bits_s2  <= compact;
      compact_total_s2 <= prefix_total_s1;
    end
  end

  // a beat leaves when its eighth word or the last word arrives
  assign fifo_push  = pack_advance && word_valid_s3 && (beat_word == 3'd7 || word_last_s3);
  assign fifo_final = word_last_s3;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      assign fifo_beat[WORD_WIDTH*word+:WORD_WIDTH] = (beat_word == word) ? word_data_s3 :
          beat_bits[WORD_WIDTH*word+:WORD_WIDTH];
    end
  endgenerate

  tf_fifo #(
      .WIDTH(TF_AXI_DATA_WIDTH + 1),
      .DEPTH(FIFO_DEPTH)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (pack_start || pack_stop),
      .in_valid (fifo_push),
      .in_ready (fifo_in_ready),
      .in_data  ({fifo_final, fifo_beat}),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data ({beat_final, beat_data}),
      .count    (fifo_count)
  );

endmodule
