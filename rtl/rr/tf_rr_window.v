// Window generator of the fill. A circular-buffer pass walks the columns of
// the 32-column matrix and takes 32 rows of stream 0 or 16 rows of streams 1
// and 2 per window, that is up to four whole words of stream 0 or two of each
// of streams 1 and 2. A natural-order pass takes eight entries of the three
// streams per window. We expand each window into 32 lanes and its words and
// register it for the issue stage.
module tf_rr_window (
    input       clk,
    input       rst_n,
    input       clear,
    input       start,
    input [2:0] start_pass,
    input       fold,
    input       take,
    input       stop,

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

    // issue stage
    output reg           window_valid,
    output reg [    2:0] window_pass,
    output reg           window_end,
    output reg           window_lap2,
    output reg [    4:0] window_offset,
    output reg [    5:0] window_bytes,
    output reg           window_part,
    output reg [    7:0] word_valid,
    output reg [    4:0] word_column,
    output reg [    5:0] word_turn,
    output reg [ 32-1:0] lane_valid,
    output reg [336-1:0] lane_x,
    output reg [ 32-1:0] lane_null,
    output reg [ 32-1:0] lane_want,
    output reg [192-1:0] lane_prefix,
    output reg [    5:0] want_count
);

  `include "tf_rr_pass.vh"

  localparam LANES = 32;

  `include "tf_rr_place.vh"

  // generator state
  reg gen_valid;
  reg [2:0] gen_pass;
  reg gen_end;
  reg gen_part;
  reg [4:0] gen_column;
  reg [8:0] gen_row;
  reg [14:0] gen_position;
  reg gen_lap2;
  reg gen_first;
  reg [13:0] gen_entry;
  reg pass_part;
  reg [4:0] pass_column;
  reg [8:0] pass_row;

  wire gen_natural = (gen_pass == RR_PASS_LOAD_NAT) || (gen_pass == RR_PASS_FILL_NAT);
  wire gen_move = gen_valid && (!window_valid || take) && !stop;

  // next circular-buffer window
  wire [8:0] gen_step = gen_part ? 9'd16 : 9'd32;
  wire [8:0] gen_rows_left = rows - gen_row;
  wire gen_column_end = (gen_rows_left <= gen_step);
  wire [8:0] gen_count = gen_column_end ? gen_rows_left : gen_step;
  wire [5:0] gen_lanes = gen_part ? {gen_count[4:0], 1'b0} : gen_count[5:0];
  wire gen_part_end = gen_column_end && (gen_column == 5'd31);
  wire next_part = gen_part_end ? !gen_part : gen_part;
  wire [4:0] next_column = gen_column_end ? gen_column + 5'd1 : gen_column;
  wire [8:0] next_row = gen_column_end ? 9'd0 : gen_row + gen_step;
  wire [14:0] next_position = (gen_part_end && gen_part) ? 15'd0 : gen_position + {9'd0, gen_lanes};
  wire next_wraps = (next_part == pass_part) && (next_column == pass_column) &&
      (next_row == pass_row);

  // next natural window
  wire [13:0] next_entry = gen_entry + 14'd8;
  wire next_entry_end = (next_entry >= entries);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_valid    <= 1'b0;
      gen_pass     <= RR_PASS_LOAD_CB;
      gen_end      <= 1'b0;
      gen_part     <= 1'b0;
      gen_column   <= 5'd0;
      gen_row      <= 9'd0;
      gen_position <= 15'd0;
      gen_lap2     <= 1'b0;
      gen_first    <= 1'b0;
      gen_entry    <= 14'd0;
      pass_part    <= 1'b0;
      pass_column  <= 5'd0;
      pass_row     <= 9'd0;
    end else if (clear || stop) begin
      gen_valid <= 1'b0;
      gen_end   <= 1'b0;
    end else if (start) begin
      gen_valid <= 1'b1;
      gen_pass  <= start_pass;
      gen_end   <= 1'b0;
      gen_lap2  <= 1'b0;
      gen_first <= (start_pass == RR_PASS_FILL_CB);
      gen_entry <= 14'd0;
      if (start_pass == RR_PASS_LOAD_CB) begin
        gen_part     <= 1'b0;
        gen_column   <= 5'd0;
        gen_row      <= 9'd0;
        gen_position <= 15'd0;
        pass_part    <= 1'b0;
        pass_column  <= 5'd0;
        pass_row     <= 9'd0;
      end else begin
        gen_part     <= first_part;
        gen_column   <= first_column;
        gen_row      <= first_row;
        gen_position <= first_position;
        pass_part    <= first_part;
        pass_column  <= first_column;
        pass_row     <= first_row;
      end
    end else if (gen_move) begin
      gen_first <= 1'b0;
      if (gen_end) begin
        gen_valid <= 1'b0;
        gen_end   <= 1'b0;
      end else if (gen_natural) begin
        gen_entry <= next_entry;
        gen_end   <= next_entry_end;
      end else begin
        gen_part     <= next_part;
        gen_column   <= next_column;
        gen_row      <= next_row;
        gen_position <= next_position;
        if (next_wraps) begin
          if ((gen_pass == RR_PASS_FILL_CB) && !fold) begin
            gen_lap2 <= 1'b1;
          end else begin
            gen_end <= 1'b1;
          end
        end
      end
    end
  end

  // We register the permuted column to keep the 32-way column select out of
  // the lane expansion.
  reg  [4:0] gen_column_value;
  wire [4:0] start_column = (start_pass == RR_PASS_LOAD_CB) ? 5'd0 : first_column;

  always @(posedge clk) begin
    if (!clear && !stop) begin
      if (start) begin
        gen_column_value <= colperm[5*start_column+:5];
      end else if (gen_move && !gen_end && !gen_natural) begin
        gen_column_value <= colperm[5*next_column+:5];
      end
    end
  end

  // lanes of the generator's window
  reg     [  LANES-1:0] expand_valid;
  reg     [    336-1:0] expand_x;
  reg     [        7:0] expand_words;
  reg     [  LANES-1:0] expand_null;
  reg     [  LANES-1:0] expand_want;
  reg     [6*LANES-1:0] expand_prefix;
  reg     [        5:0] expand_count;
  reg     [        5:0] expand_bytes;
  reg     [        4:0] expand_offset;

  wire    [       13:0] expand_base = {gen_row, gen_column_value};
  wire    [       13:0] expand_dummy_limit = {9'd0, dummies};
  wire    [       13:0] expand_last = kp - 14'd1;
  wire    [       15:0] expand_left = {2'b00, entries} - {2'b00, gen_entry};
  wire    [       15:0] expand_left_bytes = {expand_left[14:0], 1'b0} + expand_left;

  integer               lane;
  integer               step;
  integer               sub;
  reg     [       13:0] expand_lane_x;
  reg     [       13:0] expand_y;

  always @(*) begin
    expand_valid  = {LANES{1'b0}};
    expand_x      = 336'd0;
    expand_words  = 8'd0;
    expand_null   = {LANES{1'b0}};
    expand_want   = {LANES{1'b0}};
    expand_prefix = {6 * LANES{1'b0}};
    expand_count  = 6'd0;
    expand_bytes  = 6'd0;
    expand_offset = gen_position[4:0];
    expand_lane_x = 14'd0;
    expand_y      = 14'd0;
    if (gen_natural) begin
      expand_offset = {gen_entry[3:0], 1'b0} + gen_entry[4:0];
      expand_bytes  = (expand_left_bytes > 16'd24) ? 6'd24 : expand_left_bytes[5:0];
      for (lane = 0; lane < 24; lane = lane + 1) begin
        step = lane / 3;
        sub = lane % 3;
        expand_y = {9'd0, dummies} + gen_entry + step[13:0];
        expand_valid[lane] = !gen_end && (gen_entry + step[13:0] < entries);
        expand_x[14*lane+:14] = (sub == 2) ? expand_y - 14'd1 : expand_y;
        expand_want[lane] = expand_valid[lane];
      end
    end else begin
      expand_bytes = gen_end ? 6'd0 : gen_lanes;
      if (!gen_end) begin
        expand_words = gen_part ? {gen_count > 9'd8, 1'b1, gen_count > 9'd8, 1'b1, 4'b0000} :
            {4'b0000, gen_count > 9'd24, gen_count > 9'd16, gen_count > 9'd8, 1'b1};
      end
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        step = gen_part ? lane / 2 : lane;
        sub = gen_part ? 1 + lane % 2 : 0;
        expand_lane_x = expand_base + {step[8:0], 5'd0};
        expand_valid[lane] = !gen_end && (step < {23'd0, gen_count});
        if (sub == 2) begin
          expand_null[lane] = (expand_lane_x + 14'd1 < expand_dummy_limit) ||
              ((expand_lane_x == expand_last) && (dummies != 5'd0));
        end else begin
          expand_null[lane] = (expand_lane_x < null_limit);
        end
        case (gen_pass)
          RR_PASS_LOAD_CB: expand_want[lane] = expand_valid[lane];
          RR_PASS_FILL_CB:
          expand_want[lane] = expand_valid[lane] && !expand_null[lane] &&
              !(gen_first && (lane < first_lane));
          RR_PASS_BACK_CB: expand_want[lane] = expand_valid[lane] && !expand_null[lane];
          default: expand_want[lane] = 1'b0;
        endcase
      end
    end

    // prefix counts of the wanted bytes
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      expand_prefix[6*lane+:6] = expand_count;
      expand_count = expand_count + {5'd0, expand_want[lane]};
    end
  end

  // issue stage registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid <= 1'b0;
      window_pass  <= RR_PASS_LOAD_CB;
      window_end   <= 1'b0;
      window_lap2  <= 1'b0;
    end else if (clear || stop) begin
      window_valid <= 1'b0;
      window_end   <= 1'b0;
    end else if (gen_move) begin
      window_valid <= 1'b1;
      window_pass  <= gen_pass;
      window_end   <= gen_end;
      window_lap2  <= gen_lap2;
    end else if (take) begin
      window_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (gen_move) begin
      window_offset <= expand_offset;
      window_bytes  <= expand_bytes;
      window_part   <= gen_part;
      word_valid    <= gen_natural ? 8'd0 : expand_words;
      word_column   <= gen_column_value;
      word_turn     <= rr_place_turn(gen_row[8:3]);
      lane_valid    <= expand_valid;
      lane_x        <= expand_x;
      lane_null     <= expand_null;
      lane_want     <= expand_want;
      lane_prefix   <= expand_prefix;
      want_count    <= expand_count;
    end
  end

endmodule
