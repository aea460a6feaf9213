// Fill pipeline of one soft buffer. A window from tf_rr_window issues once the
// read stream holds its bytes. In stage a we spread the bytes onto lanes and
// read the words of the window from the banks, in stage b we add each byte to
// the old one and rebuild the words, and in stage c we write them back whole
// and hand the bytes to the HARQ output packer.
module tf_rr_fill (
    input clk,
    input rst_n,

    // pass control
    input         pass_start,
    input  [ 2:0] pass_kind,
    input         pass_output,
    input         pass_combine,
    input         pass_fold,
    input  [15:0] pass_pulls,
    input  [19:0] pass_limit,
    input         stop,
    output        pass_done,
    output        fill_idle,

    // job geometry
    input [  8:0] rows,
    input [ 13:0] kp,
    input [  4:0] dummies,
    input [ 13:0] null_limit,
    input [ 13:0] entries,
    input [159:0] colperm,
    input         first_part,
    input [  4:0] first_column,
    input [  8:0] first_row,
    input [ 14:0] first_position,
    input [  4:0] first_lane,
    input [ 15:0] usable,

    // read stream
    input          beat_valid,
    output         beat_ready,
    input  [255:0] beat_data,

    // HARQ output beats
    input          out_room,
    output         out_valid,
    output [255:0] out_data,
    output [ 31:0] out_strb,

    // soft buffer
    output reg [   27-1:0] buf_read_enable,
    output reg [ 27*7-1:0] buf_read_address,
    input      [27*64-1:0] buf_read_data,
    output reg [   27-1:0] buf_write_enable,
    output reg [ 27*7-1:0] buf_write_address,
    output reg [27*64-1:0] buf_write_data
);

  `include "tf_rr_pass.vh"
  localparam LANES = 32;
  localparam NATURAL_LANES = 24;
  localparam BANKS = 27;
  localparam WORD_WIDTH = 64;
  localparam ADDRESS_WIDTH = 7;

  // pass settings
  reg        fill_output;
  reg        fill_combine;
  reg        fill_fold;
  reg        fill_back;
  reg [19:0] fill_remaining;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_output  <= 1'b0;
      fill_combine <= 1'b0;
      fill_fold    <= 1'b0;
      fill_back    <= 1'b0;
    end else if (pass_start) begin
      fill_output  <= pass_output;
      fill_combine <= pass_combine;
      fill_fold    <= pass_fold && (pass_kind == RR_PASS_FILL_CB);
      fill_back    <= (pass_kind == RR_PASS_BACK_CB);
    end
  end

  // windows
  wire                        window_valid;
  wire [                 2:0] window_pass;
  wire                        window_end;
  wire                        window_lap2;
  wire [                 4:0] window_offset;
  wire [                 5:0] window_bytes;
  wire                        window_part;
  wire [                 7:0] window_word_valid;
  wire [                 4:0] window_word_column;
  wire [                 5:0] window_word_turn;
  wire [           LANES-1:0] window_lane_valid;
  wire [14*NATURAL_LANES-1:0] window_lane_x;
  wire [           LANES-1:0] window_lane_null;
  wire [           LANES-1:0] window_lane_want;
  wire [         6*LANES-1:0] window_lane_prefix;
  wire [                 5:0] window_want_count;
  wire                        issue;
  wire                        issue_stop;

  tf_rr_window u_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (stop),
      .start         (pass_start),
      .start_pass    (pass_kind),
      .fold          (fill_fold),
      .take          (issue),
      .stop          (issue_stop),
      .rows          (rows),
      .kp            (kp),
      .dummies       (dummies),
      .null_limit    (null_limit),
      .entries       (entries),
      .colperm       (colperm),
      .first_part    (first_part),
      .first_column  (first_column),
      .first_row     (first_row),
      .first_position(first_position),
      .first_lane    (first_lane),
      .window_valid  (window_valid),
      .window_pass   (window_pass),
      .window_end    (window_end),
      .window_lap2   (window_lap2),
      .window_offset (window_offset),
      .window_bytes  (window_bytes),
      .window_part   (window_part),
      .word_valid    (window_word_valid),
      .word_column   (window_word_column),
      .word_turn     (window_word_turn),
      .lane_valid    (window_lane_valid),
      .lane_x        (window_lane_x),
      .lane_null     (window_lane_null),
      .lane_want     (window_lane_want),
      .lane_prefix   (window_lane_prefix),
      .want_count    (window_want_count)
  );

  // read stream, or store rows in the write-back lap
  wire [  6:0] align_avail;
  wire [255:0] align_window;
  wire [  5:0] issue_take;
  wire         align_ready;
  wire         back_valid;
  wire [255:0] back_data;
  wire         fold_consume;
  wire [  5:0] fold_take;
  wire [ 10:0] back_rows = usable[15:5] + {10'd0, (usable[4:0] != 5'd0)};
  wire [ 15:0] align_pulls = (pass_kind == RR_PASS_BACK_CB) ? {5'd0, back_rows} : pass_pulls;

  assign beat_ready = align_ready && !fill_back;

  tf_rr_align u_align (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (stop || pass_done),
      .pull_load    (pass_start),
      .pull_count   (align_pulls),
      .beat_valid   (fill_back ? back_valid : beat_valid),
      .beat_ready   (align_ready),
      .beat_data    (fill_back ? back_data : beat_data),
      .avail        (align_avail),
      .window       (align_window),
      .consume      (issue || fold_consume),
      .consume_count(fold_consume ? fold_take : issue_take)
  );

  // issue
  wire issue_fill = (window_pass == RR_PASS_FILL_CB);
  wire issue_limited = issue_fill && (fill_remaining < {14'd0, window_want_count});
  wire issue_done = issue_fill && window_lap2 && (fill_remaining == 20'd0);
  wire issue_end = window_end || issue_done;

  assign issue_take = issue_end ? 6'd0 : (issue_limited ? fill_remaining[5:0] : window_want_count);
  assign issue = window_valid && !stop && (!fill_output || out_room) &&
      (issue_end || ({1'b0, issue_take} <= align_avail));
  assign issue_stop = stop || (issue && issue_done);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_remaining <= 20'd0;
    end else if (pass_start) begin
      fill_remaining <= pass_limit;
    end else if (issue && issue_fill) begin
      fill_remaining <= fill_remaining - {14'd0, issue_take};
    end
  end

  // stage a: lanes, words and bank reads
  reg                        a_valid;
  reg                        a_end;
  reg [                 2:0] a_pass;
  reg                        a_lap2;
  reg                        a_part;
  reg [                 4:0] a_offset;
  reg [                 5:0] a_bytes;
  reg [                 7:0] a_word_valid;
  reg [                 4:0] a_word_column;
  reg [                 5:0] a_word_turn;
  reg [           LANES-1:0] a_lane_valid;
  reg [14*NATURAL_LANES-1:0] a_lane_x;
  reg [           LANES-1:0] a_lane_null;
  reg [           LANES-1:0] a_lane_want;
  reg [         6*LANES-1:0] a_lane_prefix;
  reg [               255:0] a_data;
  reg [                 5:0] a_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid      <= 1'b0;
      a_end        <= 1'b0;
      a_word_valid <= 8'd0;
      a_lane_valid <= {LANES{1'b0}};
    end else begin
      a_valid <= issue;
      a_end   <= issue && issue_end;
      if (issue) begin
        a_word_valid <= issue_end ? 8'd0 : window_word_valid;
        a_lane_valid <= issue_end ? {LANES{1'b0}} : window_lane_valid;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      a_pass        <= window_pass;
      a_lap2        <= window_lap2;
      a_part        <= window_part;
      a_offset      <= window_offset;
      a_bytes       <= window_bytes;
      a_word_column <= window_word_column;
      a_word_turn   <= window_word_turn;
      a_lane_x      <= window_lane_x;
      a_lane_null   <= window_lane_null;
      a_lane_want   <= window_lane_want;
      a_lane_prefix <= window_lane_prefix;
      a_data        <= align_window;
      a_take        <= issue_take;
    end
  end

  // bytes onto lanes
  reg     [8*LANES-1:0] a_value;
  reg     [  LANES-1:0] a_has;
  integer               value_lane;

  always @(*) begin
    for (value_lane = 0; value_lane < LANES; value_lane = value_lane + 1) begin
      a_value[8*value_lane+:8] = a_data[8*a_lane_prefix[6*value_lane+:5]+:8];
      a_has[value_lane] = a_lane_want[value_lane] && (a_lane_prefix[6*value_lane+:6] < a_take);
    end
  end

  wire a_natural = (a_pass == RR_PASS_LOAD_NAT) || (a_pass == RR_PASS_FILL_NAT);
  wire a_read = a_natural || (a_pass == RR_PASS_OUT_CB) ||
      ((a_pass == RR_PASS_FILL_CB) && (a_lap2 || fill_combine));

  wire [BANKS-1:0] a_bank_enable;
  wire [ADDRESS_WIDTH*BANKS-1:0] a_bank_address;
  wire [3*BANKS-1:0] a_bank_source;
  wire [3*BANKS-1:0] a_bank_byte;
  wire [31:0] a_word_bank;
  wire [4*NATURAL_LANES-1:0] a_lane_bank;

  tf_rr_route u_route (
      .natural     (a_natural),
      .word_valid  (a_word_valid),
      .word_column (a_word_column),
      .word_turn   (a_word_turn),
      .lane_valid  (a_lane_valid[NATURAL_LANES-1:0]),
      .lane_x      (a_lane_x),
      .bank_enable (a_bank_enable),
      .bank_address(a_bank_address),
      .bank_source (a_bank_source),
      .bank_byte   (a_bank_byte),
      .word_bank   (a_word_bank),
      .lane_bank   (a_lane_bank)
  );

  // We read the banks with no bypass from stages b and c, because a word is
  // read again four windows later at the earliest in a natural pass and a lap
  // later in a circular-buffer pass, after stage c has written it.
  always @(*) begin
    buf_read_enable  = (a_valid && a_read) ? a_bank_enable : {BANKS{1'b0}};
    buf_read_address = a_bank_address;
  end

  // stage b: combine and build the words
  reg                           b_valid;
  reg                           b_end;
  reg [                    2:0] b_pass;
  reg                           b_read;
  reg                           b_natural;
  reg                           b_part;
  reg [                    4:0] b_offset;
  reg [                    5:0] b_bytes;
  reg [              LANES-1:0] b_lane_valid;
  reg [              LANES-1:0] b_lane_null;
  reg [              LANES-1:0] b_lane_has;
  reg [            8*LANES-1:0] b_lane_value;
  reg [              BANKS-1:0] b_bank_enable;
  reg [ADDRESS_WIDTH*BANKS-1:0] b_bank_address;
  reg [            3*BANKS-1:0] b_bank_source;
  reg [            3*BANKS-1:0] b_bank_byte;
  reg [                   31:0] b_word_bank;
  reg [    4*NATURAL_LANES-1:0] b_lane_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_end   <= 1'b0;
    end else begin
      b_valid <= a_valid;
      b_end   <= a_end;
    end
  end

  always @(posedge clk) begin
    if (a_valid) begin
      b_pass         <= a_pass;
      b_read         <= a_read;
      b_natural      <= a_natural;
      b_part         <= a_part;
      b_offset       <= a_offset;
      b_bytes        <= a_bytes;
      b_lane_valid   <= a_lane_valid;
      b_lane_null    <= a_lane_null;
      b_lane_has     <= a_has;
      b_lane_value   <= a_value;
      b_bank_enable  <= a_bank_enable;
      b_bank_address <= a_bank_address;
      b_bank_source  <= a_bank_source;
      b_bank_byte    <= a_bank_byte;
      b_word_bank    <= a_word_bank;
      b_lane_bank    <= a_lane_bank;
    end
  end

  // old words, 0 to 3 of stream 0, then 0 and 1 of streams 1 and 2
  reg     [WORD_WIDTH-1:0] b_word_old     [      0:7];
  reg     [           7:0] b_bank_old_byte[0:BANKS-1];
  integer                  word;
  integer                  word_stream;
  integer                  bank;

  always @(*) begin
    word_stream = 0;
    for (word = 0; word < 8; word = word + 1) begin
      word_stream = (word < 4) ? 0 : word / 2 - 1;
      b_word_old[word] = {WORD_WIDTH{1'b0}};
      for (bank = 0; bank < 9; bank = bank + 1) begin
        if (b_word_bank[4*word+:4] == bank[3:0]) begin
          b_word_old[word] = buf_read_data[WORD_WIDTH*(9*word_stream+bank)+:WORD_WIDTH];
        end
      end
    end
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      b_bank_old_byte[bank] = buf_read_data[WORD_WIDTH*bank+8*b_bank_byte[3*bank+:3]+:8];
    end
  end

  // old byte of every lane
  reg     [8*LANES-1:0] b_lane_old;
  integer               old_lane;
  integer               old_bank;

  always @(*) begin
    b_lane_old = {8 * LANES{1'b0}};
    old_bank   = 0;
    for (old_lane = 0; old_lane < LANES; old_lane = old_lane + 1) begin
      if (b_natural) begin
        if (old_lane < NATURAL_LANES) begin
          for (old_bank = 0; old_bank < 9; old_bank = old_bank + 1) begin
            if (b_lane_bank[4*old_lane+:4] == old_bank[3:0]) begin
              b_lane_old[8*old_lane+:8] = b_bank_old_byte[9*(old_lane%3)+old_bank];
            end
          end
        end
      end else if (b_part) begin
        b_lane_old[8*old_lane+:8] = b_word_old[4+2*(old_lane%2)+old_lane/16][8*((old_lane/2)%8)+:8];
      end else begin
        b_lane_old[8*old_lane+:8] = b_word_old[old_lane/8][8*(old_lane%8)+:8];
      end
    end
  end

  // saturating adds, clamped to +-127
  reg     [8*LANES-1:0] b_new;
  reg     [        7:0] b_old;
  reg     [        7:0] b_add;
  reg     [        7:0] b_value;
  reg     [        8:0] b_sum;
  reg     [        7:0] b_sat;
  integer               lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      b_value = b_lane_value[8*lane+:8];
      b_old   = b_read ? b_lane_old[8*lane+:8] : 8'd0;
      b_add   = (b_pass == RR_PASS_FILL_NAT && !fill_combine) ? 8'd0 : b_old;
      b_sum   = {b_add[7], b_add} + {b_value[7], b_value};
      if ($signed(b_sum) > 9'sd127) begin
        b_sat = 8'd127;
      end else if ($signed(b_sum) < -9'sd127) begin
        b_sat = 8'h81;
      end else begin
        b_sat = b_sum[7:0];
      end
      case (b_pass)
        RR_PASS_LOAD_CB: begin
          b_new[8*lane+:8] = !b_lane_valid[lane] ? b_old : (b_lane_null[lane] ? 8'd0 : b_value);
        end
        RR_PASS_LOAD_NAT: begin
          b_new[8*lane+:8] = b_value;
        end
        RR_PASS_FILL_CB: begin
          if (!b_lane_valid[lane]) begin
            b_new[8*lane+:8] = b_old;
          end else if (b_lane_null[lane]) begin
            b_new[8*lane+:8] = 8'd0;
          end else begin
            b_new[8*lane+:8] = b_lane_has[lane] ? b_sat : b_old;
          end
        end
        RR_PASS_FILL_NAT: begin
          b_new[8*lane+:8] = b_sat;
        end
        RR_PASS_BACK_CB: begin
          b_new[8*lane+:8] = (b_lane_has[lane] && !b_lane_null[lane]) ? b_value : 8'd0;
        end
        default: begin
          b_new[8*lane+:8] = b_old;
        end
      endcase
    end
  end

  // new words, whole
  reg     [      WORD_WIDTH-1:0] b_word_new                            [0:7];
  reg     [WORD_WIDTH*BANKS-1:0] b_bank_data;
  reg     [           BANKS-1:0] b_bank_write;
  reg     [                 7:0] b_lane_byte;
  integer                        new_word;
  integer                        word_byte;
  integer                        data_bank;
  integer                        source;

  wire                           b_writes = (b_pass != RR_PASS_OUT_CB);

  always @(*) begin
    for (new_word = 0; new_word < 8; new_word = new_word + 1) begin
      for (word_byte = 0; word_byte < 8; word_byte = word_byte + 1) begin
        if (new_word < 4) begin
          b_word_new[new_word][8*word_byte+:8] = b_new[8*(8*new_word+word_byte)+:8];
        end else begin
          b_word_new[new_word][8*word_byte+:8] =
              b_new[8*(16*(new_word%2)+2*word_byte+new_word/2-2)+:8];
        end
      end
    end
    for (data_bank = 0; data_bank < BANKS; data_bank = data_bank + 1) begin
      b_bank_write[data_bank] = b_bank_enable[data_bank] && b_writes;
      b_lane_byte = 8'd0;
      for (source = 0; source < 8; source = source + 1) begin
        if (b_bank_source[3*data_bank+:3] == source[2:0]) begin
          b_lane_byte = b_new[8*(3*source+data_bank/9)+:8];
        end
      end
      if (b_natural) begin
        b_bank_data[WORD_WIDTH*data_bank+:WORD_WIDTH] =
            buf_read_data[WORD_WIDTH*data_bank+:WORD_WIDTH];
        b_bank_data[WORD_WIDTH*data_bank+8*b_bank_byte[3*data_bank+:3]+:8] = b_lane_byte;
      end else begin
        b_bank_data[WORD_WIDTH*data_bank+:WORD_WIDTH] = (data_bank < 9) ?
            b_word_new[{1'b0, b_bank_source[3*data_bank+:2]}] :
            b_word_new[2*(data_bank/9)+2+b_bank_source[3*data_bank]];
      end
    end
  end

  // non-null lanes of the first lap, in lane order for the store
  reg     [  LANES-1:0] b_keep;
  reg     [6*LANES-1:0] b_keep_prefix;
  reg     [        5:0] b_keep_count;
  integer               keep_lane;

  always @(*) begin
    b_keep       = fill_fold ? (b_lane_valid & ~b_lane_null) : {LANES{1'b0}};
    b_keep_count = 6'd0;
    for (keep_lane = 0; keep_lane < LANES; keep_lane = keep_lane + 1) begin
      b_keep_prefix[6*keep_lane+:6] = b_keep_count;
      b_keep_count = b_keep_count + {5'd0, b_keep[keep_lane]};
    end
  end

  // stage c: write back and HARQ output
  reg                           c_valid;
  reg                           c_end;
  reg [                    4:0] c_offset;
  reg [                    5:0] c_bytes;
  reg [            8*LANES-1:0] c_new;
  reg [              BANKS-1:0] c_bank_write;
  reg [ADDRESS_WIDTH*BANKS-1:0] c_bank_address;
  reg [   WORD_WIDTH*BANKS-1:0] c_bank_data;
  reg [              LANES-1:0] c_keep;
  reg [            6*LANES-1:0] c_keep_prefix;
  reg [                    5:0] c_keep_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid      <= 1'b0;
      c_end        <= 1'b0;
      c_bank_write <= {BANKS{1'b0}};
    end else begin
      c_valid      <= b_valid;
      c_end        <= b_end;
      c_bank_write <= b_valid ? b_bank_write : {BANKS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (b_valid) begin
      c_offset       <= b_offset;
      c_bytes        <= b_bytes;
      c_new          <= b_new;
      c_bank_address <= b_bank_address;
      c_bank_data    <= b_bank_data;
      c_keep         <= b_keep;
      c_keep_prefix  <= b_keep_prefix;
      c_keep_count   <= b_keep_count;
    end
  end

  always @(*) begin
    buf_write_enable  = c_bank_write;
    buf_write_address = c_bank_address;
    buf_write_data    = c_bank_data;
  end

  // first lap into the store, compacted to the non-null lanes
  reg     [8*LANES-1:0] c_kept;
  reg     [       15:0] store_index;
  integer               kept_lane;

  always @(*) begin
    c_kept = c_new;
    for (kept_lane = 0; kept_lane < LANES; kept_lane = kept_lane + 1) begin
      if (c_keep[kept_lane]) begin
        c_kept[8*c_keep_prefix[6*kept_lane+:5]+:8] = c_new[8*kept_lane+:8];
      end
    end
  end

  wire store_chunk = c_valid && !c_end && fill_fold;
  wire store_flush = c_valid && c_end && fill_fold;
  wire store_row_valid;
  wire [255:0] store_row_data;
  // the store takes whole rows
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] store_row_strb;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_index <= 16'd0;
    end else if (pass_start) begin
      store_index <= 16'd0;
    end else if (store_chunk) begin
      store_index <= store_index + {10'd0, c_keep_count};
    end
  end

  tf_rr_pack u_store_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (stop || pass_start),
      .chunk_valid (store_chunk),
      .chunk_flush (store_flush),
      .chunk_offset(store_index[4:0]),
      .chunk_count (c_keep_count),
      .chunk_data  (c_kept),
      .beat_valid  (store_row_valid),
      .beat_data   (store_row_data),
      .beat_strb   (store_row_strb)
  );

  // later laps and write-back rows
  wire fold_done;
  wire fold_busy;

  tf_rr_fold u_fold (
      .clk         (clk),
      .rst_n       (rst_n),
      .stop        (stop),
      .size        (usable),
      .load_start  (pass_start),
      .load_valid  (store_row_valid),
      .load_data   (store_row_data),
      .fold_start  (store_flush),
      .fold_count  (fill_remaining),
      .fold_done   (fold_done),
      .fold_busy   (fold_busy),
      .fold_avail  (align_avail),
      .fold_window (align_window),
      .fold_consume(fold_consume),
      .fold_take   (fold_take),
      .back_start  (pass_start && (pass_kind == RR_PASS_BACK_CB)),
      .back_valid  (back_valid),
      .back_ready  (align_ready && fill_back),
      .back_data   (back_data)
  );

  assign pass_done = fill_fold ? fold_done : (c_valid && c_end);
  assign fill_idle = !window_valid && !a_valid && !b_valid && !c_valid && !fold_busy;

  tf_rr_pack u_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (stop),
      .chunk_valid (c_valid && !c_end && fill_output),
      .chunk_flush (c_valid && c_end && fill_output),
      .chunk_offset(c_offset),
      .chunk_count (c_bytes),
      .chunk_data  (c_new),
      .beat_valid  (out_valid),
      .beat_data   (out_data),
      .beat_strb   (out_strb)
  );

endmodule
