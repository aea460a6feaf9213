// Result buffers of the engine: hard decisions in two copies of K flops in
// natural order and a-posteriori LLRs in two copies of eight banks. The
// half-iteration writes one copy through tf_ilv's natural-order result ports
// while the other copy is scanned for the CRC or read by tf_out. Every written
// bit is compared with the bit it replaces, which is the same decoder's
// previous decision, so stability is known at the barrier.
module tf_eng_result (
    input clk,
    input rst_n,

    // write side
    input             result_copy,
    input             result_clear,
    input      [10:0] result_length,
    input      [ 7:0] result_valid,
    input      [87:0] result_address,
    input      [ 7:0] result_hard,
    input      [63:0] result_llr,
    output            result_idle,
    output reg        result_changed,

    // CRC scan
    input             crc_read,
    input             crc_copy,
    input      [ 9:0] crc_chunk,
    output reg [15:0] crc_data,

    // tf_out reads
    input              read_copy,
    input              read_enable,
    input      [  5:0] read_hard_address,
    output reg [255:0] read_hard_data,
    input      [ 10:0] read_llr_address,
    output     [ 63:0] read_llr_data
);

  `include "tf_defs.vh"

  localparam LOW_WIDTH = 7;
  localparam LOW_LINES = 128;
  localparam HIGH_LINES = TF_K_MAX / LOW_LINES;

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

  // positions
  reg [TF_MAP_UNITS-1:0] result_valid_s1;
  reg [TF_MAP_UNITS-1:0] result_hard_s1;
  reg [TF_POSITION_WIDTH-1:0] result_position_s1[0:TF_MAP_UNITS-1];
  reg result_copy_s1;
  integer position_bank;
  integer decode_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_s1 <= {TF_MAP_UNITS{1'b0}};
      result_copy_s1  <= 1'b0;
    end else begin
      result_valid_s1 <= result_valid;
      result_copy_s1  <= result_copy;
    end
  end

  always @(posedge clk) begin
    result_hard_s1 <= result_hard;
    for (position_bank = 0; position_bank < TF_MAP_UNITS; position_bank = position_bank + 1) begin
      result_position_s1[position_bank] <= result_base[position_bank] +
          {3'd0, result_address[11*position_bank+:11]};
    end
  end

  // predecode
  reg [TF_MAP_UNITS-1:0] result_valid_s2;
  reg [TF_MAP_UNITS-1:0] result_hard_s2;
  reg [LOW_LINES-1:0] result_low_s2[0:TF_MAP_UNITS-1];
  reg [HIGH_LINES-1:0] result_high_s2[0:TF_MAP_UNITS-1];
  reg result_copy_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_s2 <= {TF_MAP_UNITS{1'b0}};
      result_copy_s2  <= 1'b0;
    end else begin
      result_valid_s2 <= result_valid_s1;
      result_copy_s2  <= result_copy_s1;
    end
  end

  always @(posedge clk) begin
    result_hard_s2 <= result_hard_s1;
    for (decode_bank = 0; decode_bank < TF_MAP_UNITS; decode_bank = decode_bank + 1) begin
      result_low_s2[decode_bank] <= {{(LOW_LINES - 1) {1'b0}}, result_valid_s1[decode_bank]} <<
          result_position_s1[decode_bank][LOW_WIDTH-1:0];
      result_high_s2[decode_bank] <= {{(HIGH_LINES - 1) {1'b0}}, 1'b1} <<
          result_position_s1[decode_bank][TF_POSITION_WIDTH-1:LOW_WIDTH];
    end
  end

  // write enables and data of every bit
  reg [TF_K_MAX-1:0] result_write;
  reg [TF_K_MAX-1:0] result_data;
  reg [LOW_LINES-1:0] result_low_or;
  reg [LOW_LINES-1:0] result_low_data;
  integer write_group;
  integer write_bank;

  always @(*) begin
    for (write_group = 0; write_group < HIGH_LINES; write_group = write_group + 1) begin
      result_low_or   = {LOW_LINES{1'b0}};
      result_low_data = {LOW_LINES{1'b0}};
      for (write_bank = 0; write_bank < TF_MAP_UNITS; write_bank = write_bank + 1) begin
        if (result_high_s2[write_bank][write_group]) begin
          result_low_or = result_low_or | result_low_s2[write_bank];
          result_low_data = result_low_data |
              (result_low_s2[write_bank] & {LOW_LINES{result_hard_s2[write_bank]}});
        end
      end
      result_write[LOW_LINES*write_group+:LOW_LINES] = result_low_or;
      result_data[LOW_LINES*write_group+:LOW_LINES]  = result_low_data;
    end
  end

  // hard decision copies
  reg  [TF_K_MAX-1:0] result_hard_0;
  reg  [TF_K_MAX-1:0] result_hard_1;
  wire [TF_K_MAX-1:0] result_hard_old = result_copy_s2 ? result_hard_1 : result_hard_0;
  wire [TF_K_MAX-1:0] result_flip = result_write & (result_hard_old ^ result_data);

  always @(posedge clk) begin
    if (!result_copy_s2) begin
      result_hard_0 <= (result_hard_0 & ~result_write) | result_data;
    end else begin
      result_hard_1 <= (result_hard_1 & ~result_write) | result_data;
    end
  end

  // stability, reduced over two stages
  reg  [HIGH_LINES-1:0] result_flip_s3;
  reg                   result_busy_s3;
  wire [HIGH_LINES-1:0] result_flip_group;

  genvar group;
  generate
    for (group = 0; group < HIGH_LINES; group = group + 1) begin : g_flip
      assign result_flip_group[group] = |result_flip[LOW_LINES*group+:LOW_LINES];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_flip_s3 <= {HIGH_LINES{1'b0}};
      result_busy_s3 <= 1'b0;
      result_changed <= 1'b0;
    end else begin
      result_flip_s3 <= result_flip_group;
      result_busy_s3 <= |result_valid_s2;
      if (result_clear) begin
        result_changed <= 1'b0;
      end else if (|result_flip_s3) begin
        result_changed <= 1'b1;
      end
    end
  end

  assign result_idle = !(|result_valid) && !(|result_valid_s1) && !(|result_valid_s2) &&
      !result_busy_s3;

  // CRC chunks and tf_out beats
  localparam READ_SPAN = 64 * 256;
  localparam CRC_SPAN = 1024 * 16;

  wire [CRC_SPAN-1:0] crc_bits = {
    {(CRC_SPAN - TF_K_MAX) {1'b0}}, crc_copy ? result_hard_1 : result_hard_0
  };
  wire [READ_SPAN-1:0] read_bits = {
    {(READ_SPAN - TF_K_MAX) {1'b0}}, read_copy ? result_hard_1 : result_hard_0
  };

  always @(posedge clk) begin
    if (crc_read) begin
      crc_data <= crc_bits[16*crc_chunk+:16];
    end
    if (read_enable) begin
      read_hard_data <= read_bits[256*read_hard_address+:256];
    end
  end

  // LLR copies
  reg read_copy_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_copy_s1 <= 1'b0;
    end else if (read_enable) begin
      read_copy_s1 <= read_copy;
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < TF_MAP_UNITS; bank = bank + 1) begin : g_llr
      wire [7:0] llr_read_0;
      wire [7:0] llr_read_1;
      wire       llr_write_0 = result_valid[bank] && !result_copy;
      wire       llr_write_1 = result_valid[bank] && result_copy;
      wire       llr_read_on_0 = read_enable && !read_copy;
      wire       llr_read_on_1 = read_enable && read_copy;

      tf_ram_1rw #(
          .WIDTH     (TF_LLR_WIDTH),
          .DEPTH     (TF_SUBBLOCK_MAX),
          .ADDR_WIDTH(TF_SUBBLOCK_ADDR_WIDTH)
      ) u_llr_0 (
          .clk         (clk),
          .rst_n       (rst_n),
          .enable      (llr_write_0 || llr_read_on_0),
          .write_enable(llr_write_0),
          .address     (llr_write_0 ? result_address[11*bank+:11] : read_llr_address),
          .write_data  (result_llr[8*bank+:8]),
          .read_data   (llr_read_0)
      );

      tf_ram_1rw #(
          .WIDTH     (TF_LLR_WIDTH),
          .DEPTH     (TF_SUBBLOCK_MAX),
          .ADDR_WIDTH(TF_SUBBLOCK_ADDR_WIDTH)
      ) u_llr_1 (
          .clk         (clk),
          .rst_n       (rst_n),
          .enable      (llr_write_1 || llr_read_on_1),
          .write_enable(llr_write_1),
          .address     (llr_write_1 ? result_address[11*bank+:11] : read_llr_address),
          .write_data  (result_llr[8*bank+:8]),
          .read_data   (llr_read_1)
      );

      assign read_llr_data[8*bank+:8] = read_copy_s1 ? llr_read_1 : llr_read_0;
    end
  endgenerate

endmodule
