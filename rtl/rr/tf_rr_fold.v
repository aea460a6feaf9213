// Lap-order store of the fill and the fold of the later laps. The first fill
// lap loads the value of every non-null position into the store, in the order
// of the lap from the k0 window, 32 values a row. We then add the rest of the
// input 32 values a cycle, one row at a time, read, add and write, and start
// again at row 0 after the row that holds index N - 1, so the adds of one
// position stay in the order of m. The write-back lap reads the rows in order
// as beats for the aligner.
module tf_rr_fold (
    input clk,
    input rst_n,
    input stop,

    // non-null positions of the job
    input [15:0] size,

    // rows of the first lap, in order from row 0
    input         load_start,
    input         load_valid,
    input [255:0] load_data,

    // fold of the values after the first lap
    input         fold_start,
    input  [19:0] fold_count,
    output        fold_done,
    output        fold_busy,
    input  [ 6:0] fold_avail,
    input  [255:0] fold_window,
    output        fold_consume,
    output [ 5:0] fold_take,

    // rows for the write-back lap
    input          back_start,
    output reg     back_valid,
    input          back_ready,
    output [255:0] back_data
);

  `include "tf_rr_pass.vh"

  localparam WORD_WIDTH = 64;

  // store banks, word j of set s in bank 4 s + j
  reg  [      RR_FOLD_BANKS-1:0] store_read_enable;
  reg  [RR_FOLD_ADDRESS_WIDTH-1:0] store_read_address;
  wire [RR_FOLD_BANKS*WORD_WIDTH-1:0] store_read_data;
  reg  [      RR_FOLD_BANKS-1:0] store_write_enable;
  reg  [RR_FOLD_ADDRESS_WIDTH-1:0] store_write_address;
  reg  [                  255:0] store_write_data;

  genvar bank;
  generate
    for (bank = 0; bank < RR_FOLD_BANKS; bank = bank + 1) begin : g_bank
      tf_ram_1r1w #(
          .WIDTH     (WORD_WIDTH),
          .DEPTH     (RR_FOLD_BANK_DEPTH),
          .ADDR_WIDTH(RR_FOLD_ADDRESS_WIDTH)
      ) u_bank (
          .clk          (clk),
          .rst_n        (rst_n),
          .write_enable (store_write_enable[bank]),
          .write_address(store_write_address),
          .write_data   (store_write_data[WORD_WIDTH*(bank%4)+:WORD_WIDTH]),
          .read_enable  (store_read_enable[bank]),
          .read_address (store_read_address),
          .read_data    (store_read_data[WORD_WIDTH*bank+:WORD_WIDTH])
      );
    end
  endgenerate

  localparam [RR_FOLD_BANKS-1:0] SET_0_BANKS = 16'h000f;

  // fold rows
  reg                          fold_run;
  reg [RR_FOLD_ROW_WIDTH-1:0] fold_row;
  reg [                  19:0] fold_left;

  wire [15:0] fold_row_left = size - {2'b00, fold_row, 5'd0};
  wire [19:0] fold_limit = (fold_left < 20'd32) ? fold_left : 20'd32;
  wire fold_wrap = ({4'd0, fold_row_left} <= fold_limit);
  wire [5:0] fold_count_now = fold_wrap ? fold_row_left[5:0] : fold_limit[5:0];

  // A lap of one or two rows comes back to a row before its sum is written,
  // so we hold the read until the write has gone.
  reg                          add_valid;
  reg [RR_FOLD_ROW_WIDTH-1:0] add_row;
  reg                          write_valid;
  reg [RR_FOLD_ROW_WIDTH-1:0] write_row;

  wire fold_hazard = (add_valid && (add_row == fold_row)) ||
      (write_valid && (write_row == fold_row));

  assign fold_take = fold_count_now;
  assign fold_consume = fold_run && !stop && !fold_hazard &&
      ({1'b0, fold_count_now} <= fold_avail);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_run  <= 1'b0;
      fold_row  <= {RR_FOLD_ROW_WIDTH{1'b0}};
      fold_left <= 20'd0;
    end else if (stop) begin
      fold_run <= 1'b0;
    end else if (fold_start) begin
      fold_run  <= (fold_count != 20'd0);
      fold_row  <= {RR_FOLD_ROW_WIDTH{1'b0}};
      fold_left <= fold_count;
    end else if (fold_consume) begin
      fold_run  <= (fold_left != {14'd0, fold_count_now});
      fold_row  <= fold_wrap ? {RR_FOLD_ROW_WIDTH{1'b0}} : fold_row + 1'b1;
      fold_left <= fold_left - {14'd0, fold_count_now};
    end
  end

  // write-back rows
  reg [RR_FOLD_ROW_WIDTH-1:0] back_row;
  reg [                10:0] back_left;
  reg [                 1:0] back_set;

  wire [10:0] back_rows = size[15:5] + {10'd0, (size[4:0] != 5'd0)};
  wire back_read = (back_left != 11'd0) && (!back_valid || back_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_valid <= 1'b0;
      back_row   <= {RR_FOLD_ROW_WIDTH{1'b0}};
      back_left  <= 11'd0;
      back_set   <= 2'd0;
    end else if (stop) begin
      back_valid <= 1'b0;
      back_left  <= 11'd0;
    end else if (back_start) begin
      back_valid <= 1'b0;
      back_row   <= {RR_FOLD_ROW_WIDTH{1'b0}};
      back_left  <= back_rows;
    end else begin
      if (back_read) begin
        back_valid <= 1'b1;
        back_row   <= back_row + 1'b1;
        back_left  <= back_left - 1'b1;
        back_set   <= back_row[8:7];
      end else if (back_ready) begin
        back_valid <= 1'b0;
      end
    end
  end

  assign back_data = store_read_data[256*back_set+:256];

  // store reads, fold or write-back
  always @(*) begin
    store_read_enable  = {RR_FOLD_BANKS{1'b0}};
    store_read_address = fold_row[6:0];
    if (fold_consume) begin
      store_read_enable = SET_0_BANKS << {fold_row[8:7], 2'b00};
    end else if (back_read && !stop && !back_start) begin
      store_read_enable  = SET_0_BANKS << {back_row[8:7], 2'b00};
      store_read_address = back_row[6:0];
    end
  end

  // add stage
  reg                          add_last;
  reg [                   5:0] add_count;
  reg [                 255:0] add_input;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid <= 1'b0;
      add_last  <= 1'b0;
    end else begin
      add_valid <= fold_consume;
      add_last  <= fold_consume && (fold_left == {14'd0, fold_count_now});
    end
  end

  always @(posedge clk) begin
    if (fold_consume) begin
      add_row   <= fold_row;
      add_count <= fold_count_now;
      add_input <= fold_window;
    end
  end

  // saturating adds, clamped to +-127
  reg     [255:0] add_sum;
  reg     [  7:0] add_old;
  reg     [  7:0] add_value;
  reg     [  8:0] add_wide;
  wire    [255:0] add_row_data = store_read_data[256*add_row[8:7]+:256];
  integer         lane;

  always @(*) begin
    for (lane = 0; lane < 32; lane = lane + 1) begin
      add_old   = add_row_data[8*lane+:8];
      add_value = add_input[8*lane+:8];
      add_wide  = {add_old[7], add_old} + {add_value[7], add_value};
      if (lane >= add_count) begin
        add_sum[8*lane+:8] = add_old;
      end else if ($signed(add_wide) > 9'sd127) begin
        add_sum[8*lane+:8] = 8'd127;
      end else if ($signed(add_wide) < -9'sd127) begin
        add_sum[8*lane+:8] = 8'h81;
      end else begin
        add_sum[8*lane+:8] = add_wide[7:0];
      end
    end
  end

  // write stage, first-lap rows or folded rows
  reg                          write_last;
  reg [                 255:0] write_data;
  reg [RR_FOLD_ROW_WIDTH-1:0] load_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      write_last  <= 1'b0;
      load_row    <= {RR_FOLD_ROW_WIDTH{1'b0}};
    end else begin
      write_valid <= !stop && (add_valid || load_valid);
      write_last  <= !stop && add_valid && add_last;
      if (load_start) begin
        load_row <= {RR_FOLD_ROW_WIDTH{1'b0}};
      end else if (load_valid) begin
        load_row <= load_row + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (add_valid) begin
      write_row  <= add_row;
      write_data <= add_sum;
    end else if (load_valid) begin
      write_row  <= load_row;
      write_data <= load_data;
    end
  end

  always @(*) begin
    store_write_enable  = write_valid ? (SET_0_BANKS << {write_row[8:7], 2'b00}) :
        {RR_FOLD_BANKS{1'b0}};
    store_write_address = write_row[6:0];
    store_write_data    = write_data;
  end

  assign fold_done = write_valid && write_last;
  assign fold_busy = fold_run || add_valid || write_valid;

endmodule
