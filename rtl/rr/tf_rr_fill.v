// Fill pipeline of one soft buffer. Windows from tf_rr_window are issued
// when the read stream holds their bytes, then expanded onto their lanes,
// read from the banks, combined with saturating adds and written back three
// stages later. A pass ends with an end token that flushes the HARQ output
// packer. The same position is only touched again a lap later, at least 64
// windows on, so the read and write stages never meet on one address.
module tf_rr_fill (
    input clk,
    input rst_n,

    // pass control
    input         pass_start,
    input  [ 2:0] pass_kind,
    input         pass_output,
    input         pass_combine,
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
    output reg [ 48-1:0] buf_read_enable,
    output reg [480-1:0] buf_read_address,
    input      [384-1:0] buf_read_data,
    output reg [ 48-1:0] buf_write_enable,
    output reg [480-1:0] buf_write_address,
    output reg [384-1:0] buf_write_data,
    output reg           buf_special_write,
    output reg [    7:0] buf_special_write_data,
    input      [    7:0] buf_special_data
);

  localparam [2:0] RR_PASS_LOAD_CB = 3'd0;
  localparam [2:0] RR_PASS_FILL_CB = 3'd1;
  localparam [2:0] RR_PASS_OUT_CB = 3'd2;
  localparam [2:0] RR_PASS_LOAD_NAT = 3'd3;
  localparam [2:0] RR_PASS_FILL_NAT = 3'd4;
  localparam LANES = 32;
  localparam BANKS = 48;

  // pass settings
  reg        fill_output;
  reg        fill_combine;
  reg [19:0] fill_remaining;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_output  <= 1'b0;
      fill_combine <= 1'b0;
    end else if (pass_start) begin
      fill_output  <= pass_output;
      fill_combine <= pass_combine;
    end
  end

  // windows
  wire                window_valid;
  wire [         2:0] window_pass;
  wire                window_end;
  wire                window_lap2;
  wire [         4:0] window_offset;
  wire [         5:0] window_bytes;
  wire [   LANES-1:0] window_lane_valid;
  wire [ 2*LANES-1:0] window_lane_sub;
  wire [14*LANES-1:0] window_lane_x;
  wire [   LANES-1:0] window_lane_special;
  wire [   LANES-1:0] window_lane_null;
  wire [   LANES-1:0] window_lane_want;
  wire [ 6*LANES-1:0] window_lane_prefix;
  wire [         5:0] window_want_count;
  wire                issue;
  wire                issue_stop;

  tf_rr_window u_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (stop),
      .start         (pass_start),
      .start_pass    (pass_kind),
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
      .lane_valid    (window_lane_valid),
      .lane_sub      (window_lane_sub),
      .lane_x        (window_lane_x),
      .lane_special  (window_lane_special),
      .lane_null     (window_lane_null),
      .lane_want     (window_lane_want),
      .lane_prefix   (window_lane_prefix),
      .want_count    (window_want_count)
  );

  // read stream
  wire [  6:0] align_avail;
  wire [255:0] align_window;
  wire [  5:0] issue_take;

  tf_rr_align u_align (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (stop || pass_done),
      .pull_load    (pass_start),
      .pull_count   (pass_pulls),
      .beat_valid   (beat_valid),
      .beat_ready   (beat_ready),
      .beat_data    (beat_data),
      .avail        (align_avail),
      .window       (align_window),
      .consume      (issue),
      .consume_count(issue_take)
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

  // stage a: lanes and bytes
  reg                a_valid;
  reg                a_end;
  reg [         2:0] a_pass;
  reg                a_lap2;
  reg [         4:0] a_offset;
  reg [         5:0] a_bytes;
  reg [   LANES-1:0] a_lane_valid;
  reg [ 2*LANES-1:0] a_lane_sub;
  reg [14*LANES-1:0] a_lane_x;
  reg [   LANES-1:0] a_lane_special;
  reg [   LANES-1:0] a_lane_null;
  reg [   LANES-1:0] a_lane_want;
  reg [ 6*LANES-1:0] a_lane_prefix;
  reg [       255:0] a_data;
  reg [         5:0] a_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      a_end   <= 1'b0;
    end else begin
      a_valid <= issue;
      a_end   <= issue && issue_end;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      a_pass         <= window_pass;
      a_lap2         <= window_lap2;
      a_offset       <= window_offset;
      a_bytes        <= window_bytes;
      a_lane_valid   <= issue_end ? {LANES{1'b0}} : window_lane_valid;
      a_lane_sub     <= window_lane_sub;
      a_lane_x       <= window_lane_x;
      a_lane_special <= window_lane_special;
      a_lane_null    <= window_lane_null;
      a_lane_want    <= window_lane_want;
      a_lane_prefix  <= window_lane_prefix;
      a_data         <= align_window;
      a_take         <= issue_take;
    end
  end

  // bytes onto lanes
  reg [8*LANES-1:0] a_value;
  reg [LANES-1:0] a_has;
  integer lane;

  integer value_lane;
  always @(*) begin
    for (value_lane = 0; value_lane < LANES; value_lane = value_lane + 1) begin
      a_value[8*value_lane+:8] = a_data[8*a_lane_prefix[6*value_lane+:5]+:8];
      a_has[value_lane] = a_lane_want[value_lane] && (a_lane_prefix[6*value_lane+:6] < a_take);
    end
  end

  wire a_read = (a_pass == RR_PASS_OUT_CB) ||
      ((a_pass == RR_PASS_FILL_CB) && (a_lap2 || fill_combine)) ||
      ((a_pass == RR_PASS_FILL_NAT) && fill_combine);

  wire [4*LANES-1:0] a_lane_bank;
  wire [BANKS-1:0] a_bank_enable;
  wire [10*BANKS-1:0] a_bank_address;
  wire [5*BANKS-1:0] a_bank_lane;

  tf_rr_route #(
      .LANES(LANES)
  ) u_route (
      .lane_valid  (a_lane_valid & ~a_lane_special),
      .lane_sub    (a_lane_sub),
      .lane_x      (a_lane_x),
      .lane_bank   (a_lane_bank),
      .bank_enable (a_bank_enable),
      .bank_address(a_bank_address),
      .bank_lane   (a_bank_lane)
  );

  always @(*) begin
    buf_read_enable  = (a_valid && a_read) ? a_bank_enable : {BANKS{1'b0}};
    buf_read_address = a_bank_address;
  end

  // stage b: combine
  reg                b_valid;
  reg                b_end;
  reg [         2:0] b_pass;
  reg                b_lap2;
  reg                b_read;
  reg [         4:0] b_offset;
  reg [         5:0] b_bytes;
  reg [   LANES-1:0] b_lane_valid;
  reg [ 2*LANES-1:0] b_lane_sub;
  reg [ 4*LANES-1:0] b_lane_bank;
  reg [   LANES-1:0] b_lane_special;
  reg [   LANES-1:0] b_lane_null;
  reg [   LANES-1:0] b_lane_has;
  reg [ 8*LANES-1:0] b_lane_value;
  reg [   BANKS-1:0] b_bank_enable;
  reg [10*BANKS-1:0] b_bank_address;
  reg [ 5*BANKS-1:0] b_bank_lane;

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
      b_lap2         <= a_lap2;
      b_read         <= a_read;
      b_offset       <= a_offset;
      b_bytes        <= a_bytes;
      b_lane_valid   <= a_lane_valid;
      b_lane_sub     <= a_lane_sub;
      b_lane_bank    <= a_lane_bank;
      b_lane_special <= a_lane_special;
      b_lane_null    <= a_lane_null;
      b_lane_has     <= a_has;
      b_lane_value   <= a_value;
      b_bank_enable  <= a_bank_enable;
      b_bank_address <= a_bank_address;
      b_bank_lane    <= a_bank_lane;
    end
  end

  reg [8*LANES-1:0] b_new;
  reg [  LANES-1:0] b_write;
  reg [  BANKS-1:0] b_bank_write;
  reg [        7:0] b_old;
  reg [        7:0] b_value;
  reg [        8:0] b_sum;
  reg [        7:0] b_sat;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      b_value = b_lane_value[8*lane+:8];
      if (!b_read) begin
        b_old = 8'd0;
      end else if (b_lane_special[lane]) begin
        b_old = buf_special_data;
      end else begin
        b_old = buf_read_data[8*{b_lane_sub[2*lane+:2], b_lane_bank[4*lane+:4]}+:8];
      end
      b_sum = {b_old[7], b_old} + {b_value[7], b_value};
      if ($signed(b_sum) > 9'sd127) begin
        b_sat = 8'd127;
      end else if ($signed(b_sum) < -9'sd127) begin
        b_sat = 8'h81;
      end else begin
        b_sat = b_sum[7:0];
      end
      case (b_pass)
        RR_PASS_LOAD_CB: begin
          b_new[8*lane+:8] = b_lane_null[lane] ? 8'd0 : b_value;
          b_write[lane] = b_lane_valid[lane];
        end
        RR_PASS_LOAD_NAT: begin
          b_new[8*lane+:8] = b_value;
          b_write[lane] = b_lane_valid[lane];
        end
        RR_PASS_FILL_CB: begin
          b_new[8*lane+:8] = b_lane_null[lane] ? 8'd0 : (b_lane_has[lane] ? b_sat : b_old);
          b_write[lane] = b_lane_valid[lane] && (!b_lap2 || b_lane_has[lane]);
        end
        RR_PASS_FILL_NAT: begin
          b_new[8*lane+:8] = b_sat;
          b_write[lane] = b_lane_valid[lane];
        end
        default: begin
          b_new[8*lane+:8] = b_old;
          b_write[lane] = 1'b0;
        end
      endcase
    end
  end



  integer write_bank;
  always @(*) begin
    for (write_bank = 0; write_bank < BANKS; write_bank = write_bank + 1) begin
      b_bank_write[write_bank] = b_bank_enable[write_bank] && b_write[b_bank_lane[5*write_bank+:5]];
    end
  end

  // stage c: write back and HARQ output
  reg                    c_valid;
  reg                    c_end;
  reg     [         4:0] c_offset;
  reg     [         5:0] c_bytes;
  reg     [ 8*LANES-1:0] c_new;
  reg     [   BANKS-1:0] c_bank_write;
  reg     [10*BANKS-1:0] c_bank_address;
  reg     [ 5*BANKS-1:0] c_bank_lane;
  reg                    c_special_write;
  reg     [         7:0] c_special_data;
  reg     [         7:0] b_special_data;
  reg                    b_special_write;

  integer                special_lane;
  always @(*) begin
    b_special_write = 1'b0;
    b_special_data  = 8'd0;
    for (special_lane = 0; special_lane < LANES; special_lane = special_lane + 1) begin
      if (b_lane_special[special_lane] && b_lane_valid[special_lane] && b_write[special_lane]) begin
        b_special_write = 1'b1;
        b_special_data  = b_new[8*special_lane+:8];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid         <= 1'b0;
      c_end           <= 1'b0;
      c_bank_write    <= {BANKS{1'b0}};
      c_special_write <= 1'b0;
    end else begin
      c_valid         <= b_valid;
      c_end           <= b_end;
      c_bank_write    <= b_valid ? b_bank_write : {BANKS{1'b0}};
      c_special_write <= b_valid && b_special_write;
    end
  end

  always @(posedge clk) begin
    if (b_valid) begin
      c_offset       <= b_offset;
      c_bytes        <= b_bytes;
      c_new          <= b_new;
      c_bank_address <= b_bank_address;
      c_bank_lane    <= b_bank_lane;
      c_special_data <= b_special_data;
    end
  end

  integer data_bank;
  always @(*) begin
    buf_write_enable       = c_bank_write;
    buf_write_address      = c_bank_address;
    buf_special_write      = c_special_write;
    buf_special_write_data = c_special_data;
    for (data_bank = 0; data_bank < BANKS; data_bank = data_bank + 1) begin
      buf_write_data[8*data_bank+:8] = c_new[8*c_bank_lane[5*data_bank+:5]+:8];
    end
  end

  assign pass_done = c_valid && c_end;
  assign fill_idle = !window_valid && !a_valid && !b_valid && !c_valid;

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
