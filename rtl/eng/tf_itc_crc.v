// CRC scan, 16 natural bits per cycle
module tf_itc_crc (
    input             clk,
    input             rst_n,
    input             crc_start,
    /* verilator lint_off UNUSEDSIGNAL */
    input      [13:0] crc_k,       // a multiple of 8
    /* verilator lint_on UNUSEDSIGNAL */
    input      [23:0] crc_poly,
    input      [ 4:0] crc_length,
    input      [23:0] crc_init,
    output reg        crc_read,
    output reg [ 9:0] crc_chunk,
    input      [15:0] crc_data,
    output reg        crc_busy,
    output reg        crc_done,
    output reg        crc_pass
);

  `include "tf_defs.vh"

  localparam CHUNK_BITS = 16;

  // The register is kept left-justified in 24 bits, so the feedback tap is
  // always bit 23 and no length-dependent mux sits in the 16-step chain.
  reg     [TF_CRC_WIDTH-1:0] crc_register;
  reg     [TF_CRC_WIDTH-1:0] crc_poly_aligned;
  reg     [             9:0] crc_last_chunk;
  reg                        crc_last_half;
  reg                        crc_data_valid_s1;
  reg                        crc_data_last_s1;
  reg     [TF_CRC_WIDTH-1:0] crc_next;
  reg     [TF_CRC_WIDTH-1:0] crc_after_eight;
  reg                        crc_feedback;
  integer                    bit_index;

  wire    [             4:0] crc_shift = 5'd24 - crc_length;
  wire    [TF_CRC_WIDTH-1:0] crc_mask = {TF_CRC_WIDTH{1'b1}} >> crc_shift;

  // sixteen serial steps
  always @(*) begin
    crc_next = crc_register;
    crc_after_eight = crc_register;
    for (bit_index = 0; bit_index < CHUNK_BITS; bit_index = bit_index + 1) begin
      crc_feedback = crc_next[TF_CRC_WIDTH-1] ^ crc_data[bit_index];
      crc_next = {crc_next[TF_CRC_WIDTH-2:0], 1'b0} ^ (crc_poly_aligned & {TF_CRC_WIDTH{crc_feedback}});
      if (bit_index == 7) begin
        crc_after_eight = crc_next;
      end
    end
  end

  // chunk addresses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_read <= 1'b0;
      crc_chunk <= 10'd0;
      crc_busy <= 1'b0;
      crc_last_chunk <= 10'd0;
      crc_last_half <= 1'b0;
      crc_data_valid_s1 <= 1'b0;
      crc_data_last_s1 <= 1'b0;
    end else begin
      crc_data_valid_s1 <= crc_read;
      crc_data_last_s1  <= crc_read && (crc_chunk == crc_last_chunk);
      if (crc_start) begin
        crc_read <= 1'b1;
        crc_chunk <= 10'd0;
        crc_busy <= 1'b1;
        crc_last_chunk <= crc_k[13:4] - {9'd0, ~crc_k[3]};
        crc_last_half <= crc_k[3];
      end else if (crc_read) begin
        if (crc_chunk == crc_last_chunk) begin
          crc_read <= 1'b0;
        end else begin
          crc_chunk <= crc_chunk + 10'd1;
        end
      end else if (crc_data_last_s1) begin
        crc_busy <= 1'b0;
      end
    end
  end

  // register and verdict
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_register <= {TF_CRC_WIDTH{1'b0}};
      crc_poly_aligned <= {TF_CRC_WIDTH{1'b0}};
      crc_done <= 1'b0;
      crc_pass <= 1'b0;
    end else begin
      crc_done <= 1'b0;
      if (crc_start) begin
        crc_register <= (crc_init & crc_mask) << crc_shift;
        crc_poly_aligned <= (crc_poly & crc_mask) << crc_shift;
      end else if (crc_data_valid_s1) begin
        if (crc_data_last_s1 && crc_last_half) begin
          crc_register <= crc_after_eight;
        end else begin
          crc_register <= crc_next;
        end
        if (crc_data_last_s1) begin
          crc_done <= 1'b1;
          crc_pass <= (crc_last_half ? crc_after_eight : crc_next) == {TF_CRC_WIDTH{1'b0}};
        end
      end
    end
  end

endmodule
