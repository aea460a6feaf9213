// Symbol input of the load path. Each read beat of four symbols goes to the
// shared demapper as one group, and the returned LLR groups are packed into
// 32-byte beats that the fill takes as e(m), like circular-buffer input.
// Groups go out only while the fill takes LLRs, so a combining job does not
// hold the demapper through its HARQ lap.
module tf_rr_symbols (
    input clk,
    input rst_n,

    // job
    input         start,
    input         job_symbols,
    input  [18:0] symbol_total,
    input  [ 2:0] modulation,
    input  [ 1:0] correction,
    input         stop,
    input         take,
    output        closed,

    // symbol beats from the read stream
    input          beat_valid,
    output         beat_ready,
    input  [255:0] beat_data,

    // demapper
    output         dmp_in_valid,
    input          dmp_in_ready,
    output [255:0] dmp_in_symbols,
    output [  2:0] dmp_in_count,
    output [  2:0] dmp_in_modulation,
    output [  1:0] dmp_in_correction,
    output         dmp_in_last,
    input          dmp_out_valid,
    output         dmp_out_ready,
    input  [319:0] dmp_out_llr,
    input  [  5:0] dmp_out_count,
    input          dmp_out_last,

    // LLR beats to the fill
    output         llr_valid,
    input          llr_ready,
    output [255:0] llr_data
);

  localparam PACK_BYTES = 96;
  localparam [6:0] PACK_ACCEPT_LIMIT = 7'd56;
  localparam [6:0] BEAT_BYTES = 7'd32;

  // groups to the demapper
  reg          group_valid;
  reg  [255:0] group_symbols;
  reg  [  2:0] group_count;
  reg          group_last;
  reg  [ 18:0] symbols_left;
  reg          in_open;
  reg          out_open;

  wire         group_taken = group_valid && dmp_in_ready;
  wire         group_free = !group_valid || dmp_in_ready;
  wire         group_load = beat_valid && beat_ready;
  wire [  2:0] group_load_count = (symbols_left >= 19'd4) ? 3'd4 : symbols_left[2:0];

  // A job that stops early must still close its demapper grant. Unless its
  // last group has gone, we send one extra group of one symbol with last, and
  // we drop every returned group up to the one with out_last.
  wire         group_close = stop && in_open && group_free && !(group_valid && group_last);

  assign beat_ready = group_free && in_open && take && !stop;
  assign closed = !in_open && !out_open && !group_valid;

  assign dmp_in_valid = group_valid;
  assign dmp_in_symbols = group_symbols;
  assign dmp_in_count = group_count;
  assign dmp_in_modulation = modulation;
  assign dmp_in_correction = correction;
  assign dmp_in_last = group_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid  <= 1'b0;
      group_count  <= 3'd0;
      group_last   <= 1'b0;
      symbols_left <= 19'd0;
      in_open      <= 1'b0;
      out_open     <= 1'b0;
    end else begin
      if (group_taken) begin
        group_valid <= 1'b0;
        if (group_last) begin
          in_open <= 1'b0;
        end
      end
      if (group_load) begin
        group_valid  <= 1'b1;
        group_count  <= group_load_count;
        group_last   <= (symbols_left <= 19'd4);
        symbols_left <= symbols_left - {16'd0, group_load_count};
      end else if (group_close) begin
        group_valid <= 1'b1;
        group_count <= 3'd1;
        group_last  <= 1'b1;
      end

      if (dmp_out_valid && dmp_out_ready && dmp_out_last) begin
        out_open <= 1'b0;
      end

      if (start) begin
        symbols_left <= symbol_total;
        in_open      <= job_symbols && (symbol_total != 19'd0);
        out_open     <= job_symbols && (symbol_total != 19'd0);
      end
    end
  end

  always @(posedge clk) begin
    if (group_load) begin
      group_symbols <= beat_data;
    end
  end

  // LLR packing, one 32-byte beat at a time
  reg [8*PACK_BYTES-1:0] pack_data;
  reg [6:0] pack_count;
  reg pack_final;
  wire beat_in_ready;

  wire pack_pop = beat_in_ready && ((pack_count >= BEAT_BYTES) ||
                                    (pack_final && (pack_count != 7'd0)));
  wire pack_take = dmp_out_valid && dmp_out_ready && !stop;
  wire [6:0] pack_kept = pack_pop ? ((pack_count >= BEAT_BYTES) ? pack_count - BEAT_BYTES : 7'd0) :
      pack_count;
  wire [8*PACK_BYTES-1:0] pack_shifted = pack_pop ? {256'd0, pack_data[8*PACK_BYTES-1:256]} :
      pack_data;

  reg [319:0] pack_group;
  integer byte_index;

  always @(*) begin
    for (byte_index = 0; byte_index < 40; byte_index = byte_index + 1) begin
      pack_group[8*byte_index+:8] = (byte_index < dmp_out_count) ?
          dmp_out_llr[8*byte_index+:8] : 8'd0;
    end
  end

  wire [8*PACK_BYTES-1:0] pack_placed = {448'd0, pack_group} << {pack_kept, 3'b000};

  // room for a whole 40-byte group
  assign dmp_out_ready = stop || (pack_count <= PACK_ACCEPT_LIMIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_count <= 7'd0;
      pack_final <= 1'b0;
    end else if (start || stop) begin
      pack_count <= 7'd0;
      pack_final <= 1'b0;
    end else begin
      pack_count <= pack_kept + (pack_take ? {1'b0, dmp_out_count} : 7'd0);
      if (pack_take && dmp_out_last) begin
        pack_final <= 1'b1;
      end
    end
  end

  // bytes above pack_count are kept at zero, so a group is merged with an OR
  always @(posedge clk) begin
    if (start || stop) begin
      pack_data <= {8 * PACK_BYTES{1'b0}};
    end else if (pack_pop || pack_take) begin
      pack_data <= pack_take ? (pack_shifted | pack_placed) : pack_shifted;
    end
  end

  // LLR beats to the fill
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] beat_count;
  /* verilator lint_on UNUSEDSIGNAL */

  tf_fifo #(
      .WIDTH(256),
      .DEPTH(2)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (start || stop),
      .in_valid (pack_pop),
      .in_ready (beat_in_ready),
      .in_data  (pack_data[255:0]),
      .out_valid(llr_valid),
      .out_ready(llr_ready),
      .out_data (llr_data),
      .count    (beat_count)
  );

endmodule
