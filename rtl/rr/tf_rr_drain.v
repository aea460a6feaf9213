// Drain of a filled soft buffer into an engine slot. The load words walk the
// matrix row by row from y = ND, eight positions of all three streams each,
// and end with the four tail entries. tf_rr_tile turns the buffer's column
// words into groups of eight positions, and an aligner of two groups per
// stream cuts the words out of them. The filler rule is applied here, on the
// engine side only.
module tf_rr_drain (
    input clk,
    input rst_n,

    // job
    input         start,
    input         stop,
    input  [10:0] subblock_length,
    input  [ 8:0] rows,
    input  [ 4:0] dummies,
    input  [13:0] filler,
    input  [ 1:0] engine,
    input         slot,
    output        drain_busy,

    // soft buffer
    output [   27-1:0] buf_read_enable,
    output [ 27*7-1:0] buf_read_address,
    input  [27*64-1:0] buf_read_data,

    // engine load ports
    output [  3:0] load_valid,
    input  [  3:0] load_ready,
    output         load_slot,
    output [  2:0] load_bank,
    output [  7:0] load_word,
    output [191:0] load_data,
    output [  3:0] load_tail_valid,
    output [ 95:0] load_tail_data
);

  localparam FIFO_DEPTH = 4;
  localparam ENTRY_WIDTH = 1 + 3 + 8 + 192;

  // first group and offset, from y = ND
  wire [ 4:0] first_y = dummies - 5'd1;

  // word sequence, steps 8 w to 8 w + 7 in word w
  reg         seq_run;
  reg         seq_tail;
  reg  [ 2:0] seq_bank;
  reg  [ 7:0] seq_word;
  reg  [10:0] seq_step;
  reg  [13:0] seq_entry;
  reg  [13:0] seq_bank_entry;

  wire [ 2:0] fifo_count;
  reg  [ 1:0] align_count;
  wire        word_push = seq_run && !stop && (align_count == 2'd2) && (fifo_count < FIFO_DEPTH);
  wire [10:0] seq_step_next = seq_step + 11'd8;
  wire        seq_bank_end = (seq_step_next >= subblock_length);
  wire [ 3:0] seq_left = subblock_length[3:0] - seq_step[3:0];
  wire [ 3:0] word_positions = seq_tail ? 4'd4 : (seq_bank_end ? seq_left : 4'd8);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_run        <= 1'b0;
      seq_tail       <= 1'b0;
      seq_bank       <= 3'd0;
      seq_word       <= 8'd0;
      seq_step       <= 11'd0;
      seq_entry      <= 14'd0;
      seq_bank_entry <= 14'd0;
    end else if (stop) begin
      seq_run <= 1'b0;
    end else if (start) begin
      seq_run        <= 1'b1;
      seq_tail       <= 1'b0;
      seq_bank       <= 3'd0;
      seq_word       <= 8'd0;
      seq_step       <= 11'd0;
      seq_entry      <= 14'd0;
      seq_bank_entry <= 14'd0;
    end else if (word_push) begin
      if (seq_tail) begin
        seq_run <= 1'b0;
      end else if (seq_bank_end) begin
        seq_word       <= 8'd0;
        seq_step       <= 11'd0;
        seq_bank       <= seq_bank + 3'd1;
        seq_entry      <= seq_bank_entry + {3'd0, subblock_length};
        seq_bank_entry <= seq_bank_entry + {3'd0, subblock_length};
        seq_tail       <= (seq_bank == 3'd7);
      end else begin
        seq_word  <= seq_word + 8'd1;
        seq_step  <= seq_step_next;
        seq_entry <= seq_entry + 14'd8;
      end
    end
  end

  // corner turn
  wire         group_valid;
  wire         group_take;
  wire [191:0] group_data;

  tf_rr_tile u_tile (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start),
      .stop            (stop),
      .first_slot      (first_y[4:3]),
      .rows            (rows),
      .group_valid     (group_valid),
      .group_take      (group_take),
      .group_data      (group_data),
      .buf_read_enable (buf_read_enable),
      .buf_read_address(buf_read_address),
      .buf_read_data   (buf_read_data)
  );

  // aligner, groups G and G + 1 of every stream
  reg  [191:0] align_low;
  reg  [191:0] align_high;
  reg  [  2:0] align_offset;

  wire [  3:0] align_sum = {1'b0, align_offset} + word_positions;
  wire         align_shift = word_push && align_sum[3];
  wire [  1:0] align_kept = align_count - {1'b0, align_shift};

  assign group_take = seq_run && !stop && group_valid && (align_kept != 2'd2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_count  <= 2'd0;
      align_offset <= 3'd0;
    end else if (stop) begin
      align_count <= 2'd0;
    end else if (start) begin
      align_count  <= 2'd0;
      align_offset <= first_y[2:0];
    end else begin
      align_count <= align_kept + {1'b0, group_take};
      if (word_push) begin
        align_offset <= align_sum[2:0];
      end
    end
  end

  always @(posedge clk) begin
    if (align_shift) begin
      align_low <= align_high;
    end
    if (group_take) begin
      if (align_kept == 2'd0) begin
        align_low <= group_data;
      end else begin
        align_high <= group_data;
      end
    end
  end

  // positions of the word, stream 2 one byte behind streams 0 and 1
  reg     [191:0] word_data;
  reg     [127:0] word_pair;
  reg     [  3:0] word_byte;
  integer         position;
  integer         stream;

  always @(*) begin
    word_data = 192'd0;
    for (stream = 0; stream < 3; stream = stream + 1) begin
      word_pair = {align_high[64*stream+:64], align_low[64*stream+:64]};
      for (position = 0; position < 8; position = position + 1) begin
        word_byte = {1'b0, align_offset} + position[3:0] + ((stream == 2) ? 4'd0 : 4'd1);
        if (position[3:0] >= word_positions) begin
          word_data[8*(3*position+stream)+:8] = 8'd0;
        end else if (stream != 2 && (seq_entry + position[13:0] < filler)) begin
          word_data[8*(3*position+stream)+:8] = 8'd127;
        end else begin
          word_data[8*(3*position+stream)+:8] = word_pair[8*word_byte+:8];
        end
      end
    end
  end

  // words to the engine
  wire                   fifo_valid;
  wire                   fifo_ready;
  wire [ENTRY_WIDTH-1:0] fifo_head;
  wire                   fifo_tail = fifo_head[ENTRY_WIDTH-1];
  reg  [            1:0] drain_engine;
  reg                    drain_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_engine <= 2'd0;
      drain_slot   <= 1'b0;
    end else if (start) begin
      drain_engine <= engine;
      drain_slot   <= slot;
    end
  end

  tf_fifo #(
      .WIDTH(ENTRY_WIDTH),
      .DEPTH(FIFO_DEPTH)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (word_push),
      .in_ready (fifo_in_ready),
      .in_data  ({seq_tail, seq_bank, seq_word, word_data}),
      .out_valid(fifo_valid),
      .out_ready(fifo_ready),
      .out_data (fifo_head),
      .count    (fifo_count)
  );

  wire [3:0] drain_select = 4'd1 << drain_engine;

  assign fifo_ready      = fifo_valid && (fifo_tail || load_ready[drain_engine]);
  assign load_valid      = (fifo_valid && !fifo_tail) ? drain_select : 4'd0;
  assign load_tail_valid = (fifo_valid && fifo_tail) ? drain_select : 4'd0;
  assign load_slot       = drain_slot;
  assign load_bank       = fifo_head[ENTRY_WIDTH-2-:3];
  assign load_word       = fifo_head[ENTRY_WIDTH-5-:8];
  assign load_data       = fifo_head[191:0];
  assign load_tail_data  = fifo_head[95:0];
  assign drain_busy      = seq_run || fifo_valid;

endmodule
