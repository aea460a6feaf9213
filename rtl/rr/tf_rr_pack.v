// Packs the HARQ output bytes of the fill into 32-byte beats with strobes.
// A chunk of up to 32 bytes lands at its own position, so a beat goes out
// when its last lane is written, and a flush sends the partial beat.
module tf_rr_pack (
    input              clk,
    input              rst_n,
    input              clear,
    input              chunk_valid,
    input              chunk_flush,
    input      [  4:0] chunk_offset,
    input      [  5:0] chunk_count,
    input      [255:0] chunk_data,
    output reg         beat_valid,
    output reg [255:0] beat_data,
    output reg [ 31:0] beat_strb
);

  reg [255:0] pack_data;
  reg [31:0] pack_strb;

  wire [4:0] pack_offset = chunk_offset;
  wire [63:0] pack_lane_mask = ({32'd0, {32{1'b1}}} >> (6'd32 - chunk_count)) << pack_offset;
  wire [511:0] pack_spread = {256'd0, chunk_data} << {pack_offset, 3'b000};

  reg [255:0] pack_low_data;
  reg [31:0] pack_low_strb;
  integer lane;

  // merge into the open beat
  always @(*) begin
    pack_low_data = pack_data;
    pack_low_strb = pack_strb | pack_lane_mask[31:0];
    for (lane = 0; lane < 32; lane = lane + 1) begin
      if (pack_lane_mask[lane]) begin
        pack_low_data[8*lane+:8] = pack_spread[8*lane+:8];
      end
    end
  end

  // full beat, or partial beat on a flush
  always @(*) begin
    beat_valid = 1'b0;
    beat_data  = pack_low_data;
    beat_strb  = pack_low_strb;
    if (chunk_valid) begin
      beat_valid = pack_lane_mask[31];
    end else if (chunk_flush) begin
      beat_valid = (pack_strb != 32'd0);
      beat_data  = pack_data;
      beat_strb  = pack_strb;
    end
  end

  // open beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_strb <= 32'd0;
    end else if (clear || chunk_flush) begin
      pack_strb <= 32'd0;
    end else if (chunk_valid) begin
      pack_strb <= pack_lane_mask[31] ? pack_lane_mask[63:32] : pack_low_strb;
    end
  end

  always @(posedge clk) begin
    if (chunk_valid) begin
      pack_data <= pack_lane_mask[31] ? pack_spread[511:256] : pack_low_data;
    end
  end

endmodule
