// Natural order words to matrix words
module tf_enc_align #(
    parameter OFFSET = 4
) (
    input              clk,
    input              rst_n,
    input              align_start,
    input      [  1:0] align_shift_select,
    input              align_push,
    input      [255:0] align_word,
    input              align_flush,
    output reg         align_write,
    output reg [  5:0] align_address,
    output reg [255:0] align_data
);

  `include "tf_defs.vh"

  localparam WIDTH = TF_AXI_DATA_WIDTH;

  // word of the last push
  reg  [  WIDTH-1:0] previous_word;
  reg  [        5:0] next_address;
  reg  [  WIDTH-1:0] shifted_word;
  // only the window of the job's shift is read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*WIDTH-1:0] joined_word;
  /* verilator lint_on UNUSEDSIGNAL */

  // Bit k of the stream moves to k + OFFSET + 8 align_shift_select, so each
  // pushed word completes one matrix word. A flush joins an empty word above
  // the last one.
  assign joined_word = {align_flush ? {WIDTH{1'b0}} : align_word, previous_word};

  always @(*) begin
    case (align_shift_select)
      2'd0: shifted_word = joined_word[WIDTH-OFFSET+:WIDTH];
      2'd1: shifted_word = joined_word[WIDTH-OFFSET-8+:WIDTH];
      2'd2: shifted_word = joined_word[WIDTH-OFFSET-16+:WIDTH];
      default: shifted_word = joined_word[WIDTH-OFFSET-24+:WIDTH];
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_word <= {WIDTH{1'b0}};
      next_address  <= 6'd0;
      align_write   <= 1'b0;
      align_address <= 6'd0;
    end else begin
      align_write <= align_push || align_flush;
      if (align_start) begin
        previous_word <= {WIDTH{1'b0}};
        next_address  <= 6'd0;
      end else if (align_push || align_flush) begin
        previous_word <= align_word;
        next_address  <= next_address + 6'd1;
        align_address <= next_address;
      end
    end
  end

  always @(posedge clk) begin
    if (align_push || align_flush) begin
      align_data <= shifted_word;
    end
  end

endmodule
