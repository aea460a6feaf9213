// Rate matcher walk of the circular buffer, one chunk a cycle. A chunk is 16
// rows of one d0 column or 8 rows of one d1/d2 column pair. When R is 8 or
// less a stream fits in one word, and a chunk holds as many whole columns as
// fit in 16 places. Dummy, filler and tail places are masked or replaced
// rather than skipped, and the walk runs lap after lap from the chunk of k0
// until the packer has all E bits.
module tf_enc_match (
    input clk,
    input rst_n,

    // job
    input          match_setup,
    input  [  8:0] match_rows,
    input  [  4:0] match_dummies,
    input  [ 13:0] match_filler,
    input  [ 14:0] match_k0,
    input  [159:0] match_colperm,
    input  [  3:0] match_tail_d0,
    input  [  3:0] match_tail_d1,
    input  [  3:0] match_tail_d2,
    output         match_ready,
    input          match_run,
    input          match_stop,
    input          match_advance,

    // stream reads
    output         match_read,
    output [  5:0] match_d0_address0,
    output [  5:0] match_d0_address1,
    output [  5:0] match_parity_address,
    input  [255:0] match_d0_data0,
    input  [255:0] match_d0_data1,
    input  [255:0] match_d1_data,
    input  [255:0] match_d2_data,

    // chunks to the packer
    output reg        chunk_valid,
    output reg [15:0] chunk_bits,
    output reg [15:0] chunk_mask
);

  `include "tf_defs.vh"

  localparam [4:0] LAST_SLOT = 5'd31;
  localparam ROW_WIDTH = 9;
  localparam WORD_WIDTH = 6;
  localparam [WORD_WIDTH-1:0] LAST_WORD = 6'd35;
  localparam DIVIDE_STEPS = 5;
  localparam [3:0] DIVIDE_LAST = DIVIDE_STEPS - 1;
  localparam [3:0] SETUP_LAST = 4'd15;
  localparam PLACES = 16;
  localparam SPAN = 8;
  localparam [ROW_WIDTH-1:0] NARROW_ROWS = 9'd8;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_DIVIDE = 2'd1;
  localparam [1:0] STATE_READY = 2'd2;
  localparam [1:0] STATE_WALK = 2'd3;

  reg  [           1:0] match_state;
  reg  [ ROW_WIDTH-1:0] rows;
  reg  [           4:0] dummies;
  reg  [TF_K_WIDTH-1:0] filler;
  reg  [TF_K_WIDTH-1:0] null_limit;
  reg  [         159:0] colperm;
  reg  [           3:0] divide_count;

  // column and row of each place of a chunk when R is 8 or less
  reg                   narrow;
  reg  [  PLACES*3-1:0] place_column;
  reg  [  PLACES*3-1:0] place_row;
  reg  [           2:0] count_column;
  reg  [           2:0] count_row;
  reg  [           3:0] columns_single;
  reg  [           3:0] columns_pair;
  reg  [    SPAN*5-1:0] read_columns_s1;
  reg  [      SPAN-1:0] read_slots_s1;
  reg  [TF_K_WIDTH-1:0] divide_remainder;
  reg  [           4:0] divide_quotient;

  // start place of k0
  reg                   start_section;
  reg                   start_second;
  reg  [ ROW_WIDTH-1:0] start_row;

  // walker, chunk being read
  reg                   walk_section;
  reg  [           4:0] walk_slot;
  reg  [WORD_WIDTH-1:0] walk_word;
  reg                   walk_first;

  // returned chunk
  reg                   read_valid_s1;
  reg                   read_section_s1;
  reg  [           4:0] read_column_s1;
  reg  [WORD_WIDTH-1:0] read_word_s1;
  reg                   read_first_s1;

  wire [           4:0] walk_column;
  wire [           4:0] next_slot;
  wire [           4:0] next_column;
  // a column starts at the word of its first row
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ ROW_WIDTH-1:0] next_low;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  next_section;
  wire [WORD_WIDTH-1:0] step_word;
  wire                  column_end;
  wire [           5:0] narrow_next;
  wire                  narrow_wrap;
  wire [    SPAN*5-1:0] walk_columns;
  wire [      SPAN-1:0] walk_slots;
  wire                  walking;
  wire [TF_K_WIDTH+1:0] start_offset;
  wire [TF_K_WIDTH-1:0] start_index;
  wire [TF_K_WIDTH+4:0] divide_trial;
  wire                  divide_take;

  // first non-null row of a column
  function automatic [ROW_WIDTH-1:0] low_row;
    input [4:0] slot_column;
    input [4:0] dummy_count;
    input [TF_K_WIDTH-1:0] filler_count;
    // the limit is below 2^14 and only its rows count
    /* verilator lint_off UNUSEDSIGNAL */
    reg [TF_K_WIDTH:0] limit;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      limit   = {1'b0, filler_count} + {10'd0, dummy_count} + 15'd31 - {10'd0, slot_column};
      low_row = limit[ROW_WIDTH+4:5];
    end
  endfunction

  assign walking = (match_state == STATE_WALK) && match_run && !match_stop;
  assign match_ready = (match_state == STATE_READY) || (match_state == STATE_WALK);
  assign match_read = walking && match_advance;

  assign walk_column = colperm[5*walk_slot+:5];
  assign next_slot = walk_slot + 5'd1;
  assign next_column = colperm[5*next_slot+:5];
  assign next_low = low_row(next_column, dummies, filler);
  assign next_section = (walk_slot == LAST_SLOT) ? !walk_section : walk_section;
  assign step_word = walk_word + (walk_section ? 6'd1 : 6'd2);
  assign column_end = {1'b0, step_word, 3'b000} >= {1'b0, rows};
  assign narrow_next = {1'b0, walk_slot} + {2'b00, walk_section ? columns_pair : columns_single};
  assign narrow_wrap = narrow_next[5];

  assign match_d0_address0 = walk_word;
  assign match_d0_address1 = (walk_word == LAST_WORD) ? walk_word : walk_word + 6'd1;
  assign match_parity_address = walk_word;

  // k0 as section, index and stream
  assign start_offset = {1'b0, match_k0} - {2'b00, match_rows, 5'd0};
  assign start_index = start_offset[TF_K_WIDTH+1] ? match_k0[TF_K_WIDTH-1:0] :
      start_offset[TF_K_WIDTH:1];

  // j div R, restoring division
  assign divide_trial = {10'd0, rows} << (DIVIDE_LAST[2:0] - divide_count[2:0]);
  assign divide_take = {5'd0, divide_remainder} >= divide_trial;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_state      <= STATE_IDLE;
      rows             <= {ROW_WIDTH{1'b0}};
      dummies          <= 5'd0;
      filler           <= {TF_K_WIDTH{1'b0}};
      null_limit       <= {TF_K_WIDTH{1'b0}};
      colperm          <= 160'd0;
      divide_count     <= 4'd0;
      divide_remainder <= {TF_K_WIDTH{1'b0}};
      divide_quotient  <= 5'd0;
      narrow           <= 1'b0;
      place_column     <= {PLACES * 3{1'b0}};
      place_row        <= {PLACES * 3{1'b0}};
      count_column     <= 3'd0;
      count_row        <= 3'd0;
      columns_single   <= 4'd0;
      columns_pair     <= 4'd0;
      start_section    <= 1'b0;
      start_second     <= 1'b0;
      start_row        <= {ROW_WIDTH{1'b0}};
      walk_section     <= 1'b0;
      walk_slot        <= 5'd0;
      walk_word        <= {WORD_WIDTH{1'b0}};
      walk_first       <= 1'b0;
      read_valid_s1    <= 1'b0;
    end else if (match_setup) begin
      rows             <= match_rows;
      dummies          <= match_dummies;
      filler           <= match_filler;
      null_limit       <= match_filler + {9'd0, match_dummies};
      colperm          <= match_colperm;
      start_section    <= !start_offset[TF_K_WIDTH+1];
      start_second     <= !start_offset[TF_K_WIDTH+1] && start_offset[0];
      divide_count     <= 4'd0;
      divide_remainder <= start_index;
      divide_quotient  <= 5'd0;
      narrow           <= (match_rows <= NARROW_ROWS);
      count_column     <= 3'd0;
      count_row        <= 3'd0;
      columns_single   <= 4'd0;
      columns_pair     <= 4'd0;
      read_valid_s1    <= 1'b0;
      match_state      <= STATE_DIVIDE;
    end else if (match_stop) begin
      read_valid_s1 <= 1'b0;
      match_state   <= STATE_IDLE;
    end else begin
      case (match_state)
        // k0 division in the first five cycles, the place table in all sixteen
        STATE_DIVIDE: begin
          divide_count <= divide_count + 4'd1;
          if (divide_count <= DIVIDE_LAST) begin
            divide_quotient <= {divide_quotient[3:0], divide_take};
            if (divide_take) begin
              divide_remainder <= divide_remainder - divide_trial[TF_K_WIDTH-1:0];
            end
          end
          place_column[3*divide_count+:3] <= count_column;
          place_row[3*divide_count+:3] <= count_row;
          if ({6'd0, count_row} + 9'd1 == rows) begin
            count_row <= 3'd0;
            count_column <= count_column + 3'd1;
            columns_single <= columns_single + 4'd1;
            if (!divide_count[3]) begin
              columns_pair <= columns_pair + 4'd1;
            end
          end else begin
            count_row <= count_row + 3'd1;
          end
          if (divide_count == SETUP_LAST) begin
            match_state <= STATE_READY;
          end
        end

        STATE_READY: begin
          walk_section <= start_section;
          walk_slot    <= divide_quotient;
          walk_word    <= divide_remainder[ROW_WIDTH-1:3];
          walk_first   <= 1'b1;
          start_row    <= divide_remainder[ROW_WIDTH-1:0];
          if (match_run) begin
            match_state <= STATE_WALK;
          end
        end

        STATE_WALK: begin
          if (match_advance) begin
            read_valid_s1 <= walking;
            if (walking) begin
              walk_first <= 1'b0;
              if (narrow) begin
                walk_section <= narrow_wrap ? !walk_section : walk_section;
                walk_slot    <= narrow_wrap ? 5'd0 : narrow_next[4:0];
              end else if (column_end) begin
                walk_section <= next_section;
                walk_slot    <= next_slot;
                walk_word    <= next_section ? {WORD_WIDTH{1'b0}} : next_low[ROW_WIDTH-1:3];
              end else begin
                walk_word <= step_word;
              end
            end
          end
        end

        default: match_state <= STATE_IDLE;
      endcase
    end
  end

  // columns of a narrow chunk
  genvar span;
  generate
    for (span = 0; span < SPAN; span = span + 1) begin : g_span
      wire [5:0] slot = {1'b0, walk_slot} + span;
      assign walk_columns[5*span+:5] = colperm[5*slot[4:0]+:5];
      assign walk_slots[span] = !slot[5];
    end
  endgenerate

  always @(posedge clk) begin
    if (match_read) begin
      read_columns_s1 <= walk_columns;
      read_slots_s1   <= walk_slots;
      read_section_s1 <= walk_section;
      read_column_s1  <= walk_column;
      read_word_s1    <= walk_word;
      read_first_s1   <= walk_first;
    end
  end

  // chunk bits and null masks
  reg     [         15:0] extract_bits;
  reg     [         15:0] extract_mask;
  reg     [ROW_WIDTH-1:0] row;
  reg                     last_row;
  reg                     before_start;
  reg     [          2:0] narrow_span;
  reg     [          2:0] narrow_row;
  reg     [          4:0] narrow_column;
  reg     [          4:0] column;
  reg     [          7:0] entry;
  reg                     narrow_inside;
  reg     [          3:0] narrow_columns;
  integer                 place;
  integer                 pair;

  // The words of the places are chosen once per chunk, so every place needs
  // only its own bit select. Even and odd places differ in d1/d2 chunks, and
  // the upper eight places read the second d0 word in a 16-row chunk.
  wire    [        255:0] source_even_low;
  wire    [        255:0] source_odd_low;
  wire    [        255:0] source_even_high;
  wire    [        255:0] source_odd_high;
  wire    [        255:0] source_d0_high;

  assign source_d0_high   = narrow ? match_d0_data0 : match_d0_data1;
  assign source_even_low  = read_section_s1 ? match_d1_data : match_d0_data0;
  assign source_odd_low   = read_section_s1 ? match_d2_data : match_d0_data0;
  assign source_even_high = read_section_s1 ? match_d1_data : source_d0_high;
  assign source_odd_high  = read_section_s1 ? match_d2_data : source_d0_high;

  always @(*) begin
    extract_bits   = 16'd0;
    extract_mask   = 16'd0;
    narrow_columns = read_section_s1 ? columns_pair : columns_single;
    for (place = 0; place < 16; place = place + 1) begin
      pair = read_section_s1 ? place / 2 : place;

      // place row and column
      narrow_span = place_column[3*pair+:3];
      narrow_row = place_row[3*pair+:3];
      narrow_column = read_columns_s1[5*narrow_span+:5];
      narrow_inside = read_slots_s1[narrow_span] && ({1'b0, narrow_span} < narrow_columns);
      if (narrow) begin
        row = {6'd0, narrow_row};
        column = narrow_column;
        entry = {narrow_row, narrow_column};
      end else begin
        row = {read_word_s1, 3'b000} + pair[ROW_WIDTH-1:0];
        column = read_column_s1;
        entry = {pair[2:0], read_column_s1};
      end
      last_row = (row == rows - 1'b1);
      before_start = read_first_s1 && (!narrow || narrow_span == 3'd0) && (row < start_row);
      if (place < 8) begin
        extract_bits[place] = (place % 2 == 0) ? source_even_low[entry] : source_odd_low[entry];
      end else begin
        extract_bits[place] = (place % 2 == 0) ? source_even_high[entry] : source_odd_high[entry];
      end

      if (!read_section_s1) begin
        // d0, dummy and filler rows below lo(c)
        if (last_row && column >= 5'd28) begin
          extract_bits[place] = match_tail_d0[column[1:0]];
        end
        extract_mask[place] = (narrow ? narrow_inside : row < rows) && {row, column} >= null_limit && !before_start;
      end else if (place % 2 == 0) begin
        // d1, as d0, and skipped at the start row when k0 is a d2 place
        if (last_row && column >= 5'd28) begin
          extract_bits[place] = match_tail_d1[column[1:0]];
        end
        extract_mask[place] = (narrow ? narrow_inside : row < rows) && {row, column} >= null_limit && !before_start &&
            !(read_first_s1 && (!narrow || narrow_span == 3'd0) && row == start_row &&
              start_second);
      end else begin
        // d2, dummy in row 0 of the low columns and in the last place
        if (last_row && column >= 5'd27 && column <= 5'd30) begin
          extract_bits[place] = match_tail_d2[column[1:0]+2'd1];
        end
        extract_mask[place] = (narrow ? narrow_inside : row < rows) && !before_start &&
            !(row == {ROW_WIDTH{1'b0}} && {1'b0, column} + 6'd1 < {1'b0, dummies}) &&
            !(last_row && column == 5'd31);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_valid <= 1'b0;
    end else if (match_setup || match_stop) begin
      chunk_valid <= 1'b0;
    end else if (match_advance) begin
      chunk_valid <= read_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (match_advance) begin
      chunk_bits <= extract_bits;
      chunk_mask <= extract_mask;
    end
  end

endmodule
