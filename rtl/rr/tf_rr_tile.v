// Corner turn of the drain. The soft buffer holds the matrix by columns and
// the drain walks it by rows, so each of four flop slots takes the column
// words of one row group for eight columns and hands out one row of them per
// take. The loader fills row group 0 from the first slot on and later row
// groups in slot order, which is the order in which the takes free the slots.
module tf_rr_tile (
    input clk,
    input rst_n,

    // drain
    input          start,
    input          stop,
    input  [  1:0] first_slot,
    input  [  8:0] rows,
    output         group_valid,
    input          group_take,
    output [191:0] group_data,

    // soft buffer
    output reg [   27-1:0] buf_read_enable,
    output reg [ 27*7-1:0] buf_read_address,
    input      [27*64-1:0] buf_read_data
);

  `include "tf_rr_place.vh"

  localparam SLOTS = 4;
  localparam WORD_WIDTH = 64;
  localparam ADDRESS_WIDTH = 7;

  // slot state
  reg [SLOTS-1:0] slot_full;
  reg [SLOTS-1:0] slot_free;

  // loader
  reg load_run;
  reg [5:0] load_group;
  reg [5:0] load_turn;
  reg [1:0] load_slot;
  reg read_valid;
  reg [1:0] read_slot;
  reg [3:0] read_turn;

  wire [5:0] row_groups = rows[8:3] + {5'd0, rows[2:0] != 3'd0};
  wire load_issue = load_run && !stop && slot_free[load_slot];
  wire [1:0] load_slot_next = load_slot + 2'd1;
  wire load_group_end = (load_group == 6'd0) ? (load_slot_next == first_slot) : (load_slot == 2'd3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_run   <= 1'b0;
      load_group <= 6'd0;
      load_turn  <= 6'd0;
      load_slot  <= 2'd0;
      read_valid <= 1'b0;
      read_slot  <= 2'd0;
      read_turn  <= 4'd0;
    end else if (stop) begin
      load_run   <= 1'b0;
      read_valid <= 1'b0;
    end else if (start) begin
      load_run   <= 1'b1;
      load_group <= 6'd0;
      load_turn  <= 6'd0;
      load_slot  <= first_slot;
      read_valid <= 1'b0;
    end else begin
      read_valid <= load_issue;
      if (load_issue) begin
        read_slot <= load_slot;
        read_turn <= load_turn[3:0];
        if (load_group_end) begin
          load_slot  <= 2'd0;
          load_group <= load_group + 6'd1;
          load_turn  <= rr_place_next_turn(load_turn);
          load_run   <= (load_group + 6'd1 != row_groups);
        end else begin
          load_slot <= load_slot_next;
        end
      end
    end
  end

  // bank reads, column (b + u) mod 9 of every bank b
  reg     [3:0] read_column;
  integer       stream;
  integer       bank;

  always @(*) begin
    buf_read_enable  = {27{1'b0}};
    buf_read_address = {27 * ADDRESS_WIDTH{1'b0}};
    for (stream = 0; stream < 3; stream = stream + 1) begin
      for (bank = 0; bank < 9; bank = bank + 1) begin
        read_column = rr_place_column(bank[3:0], load_turn[3:0]);
        buf_read_enable[9*stream+bank] = load_issue && (read_column != 4'd8);
        buf_read_address[ADDRESS_WIDTH*(9*stream+bank)+:ADDRESS_WIDTH] =
            rr_place_address({load_slot, read_column[2:0]}, load_turn[5:4]);
      end
    end
  end

  // words back into column order
  reg     [WORD_WIDTH-1:0] read_word [0:23];
  reg     [           3:0] read_bank;
  integer                  word;
  integer                  word_bank;

  always @(*) begin
    for (word = 0; word < 24; word = word + 1) begin
      read_bank = rr_place_bank(word[2:0], read_turn);
      read_word[word] = {WORD_WIDTH{1'b0}};
      for (word_bank = 0; word_bank < 9; word_bank = word_bank + 1) begin
        if (read_bank == word_bank[3:0]) begin
          read_word[word] = buf_read_data[WORD_WIDTH*(9*(word/8)+word_bank)+:WORD_WIDTH];
        end
      end
    end
  end

  // Slots, word 8 s + p of slot q. We keep them as one flat vector written at
  // constant offsets, so synthesis infers flops and no memory.
  reg     [SLOTS*24*WORD_WIDTH-1:0] slot_word;
  integer                           write_slot;
  integer                           write_word;

  always @(posedge clk) begin
    for (write_slot = 0; write_slot < SLOTS; write_slot = write_slot + 1) begin
      if (read_valid && !stop && read_slot == write_slot[1:0]) begin
        for (write_word = 0; write_word < 24; write_word = write_word + 1) begin
          slot_word[WORD_WIDTH*(24*write_slot+write_word)+:WORD_WIDTH] <= read_word[write_word];
        end
      end
    end
  end

  // takes
  reg  [8:0] take_row;
  reg  [1:0] take_slot;
  wire       take_past = (take_row == rows);
  wire       take_frees = group_take && (take_row[2:0] == 3'd7);

  assign group_valid = take_past || slot_full[take_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_row  <= 9'd0;
      take_slot <= 2'd0;
      slot_full <= {SLOTS{1'b0}};
      slot_free <= {SLOTS{1'b0}};
    end else if (start && !stop) begin
      take_row  <= 9'd0;
      take_slot <= first_slot;
      slot_full <= {SLOTS{1'b0}};
      slot_free <= {SLOTS{1'b1}};
    end else begin
      if (group_take) begin
        take_slot <= take_slot + 2'd1;
        if (take_slot == 2'd3) begin
          take_row <= take_row + 9'd1;
        end
      end
      if (load_issue) begin
        slot_free[load_slot] <= 1'b0;
      end
      if (read_valid && !stop) begin
        slot_full[read_slot] <= 1'b1;
      end
      if (take_frees) begin
        slot_full[take_slot] <= 1'b0;
        slot_free[take_slot] <= 1'b1;
      end
    end
  end

  // group select, byte r mod 8 of the eight words of each stream
  reg     [24*WORD_WIDTH-1:0] take_words;
  reg     [            191:0] take_data;
  integer                     take_slot_index;
  integer                     take_word;

  always @(*) begin
    take_words = {24 * WORD_WIDTH{1'b0}};
    for (take_slot_index = 0; take_slot_index < SLOTS; take_slot_index = take_slot_index + 1) begin
      if (take_slot == take_slot_index[1:0]) begin
        take_words = slot_word[24*WORD_WIDTH*take_slot_index+:24*WORD_WIDTH];
      end
    end
    for (take_word = 0; take_word < 24; take_word = take_word + 1) begin
      take_data[8*take_word+:8] = take_words[WORD_WIDTH*take_word+8*take_row[2:0]+:8];
    end
  end

  assign group_data = take_past ? 192'd0 : take_data;

endmodule
