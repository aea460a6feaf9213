// Write network of the interleaver. Every lane can send one entry per cycle to
// any FIFO, and each FIFO takes up to LANES entries in a cycle and hands out
// one, which its RAM writes in the same cycle. A lane's entry lands behind the
// earlier lanes of the same cycle, so every FIFO sees its entries in lane
// order. DEPTH must be a multiple of LANES rounded up to a power of two.
module tf_ilv_net #(
    parameter LANES = 16,
    parameter BANKS = 16,
    parameter BANK_WIDTH = 4,
    parameter WIDTH = 8,
    parameter DEPTH = 48,
    parameter ROOM = 32
) (
    input                         clk,
    input                         rst_n,
    input  [           LANES-1:0] in_valid,
    input  [LANES*BANK_WIDTH-1:0] in_bank,
    input  [     LANES*WIDTH-1:0] in_data,
    output [           BANKS-1:0] out_valid,
    output [     BANKS*WIDTH-1:0] out_data,
    output                        net_room,
    output                        net_empty
);

  // The entries of one cycle take consecutive slots, so with the FIFO seen as
  // COLUMNS interleaved columns (slot modulo COLUMNS) no column gets two of
  // them. Each column then has one write port fed by one lane multiplexer,
  // where a FIFO written by every lane at any slot needs a multiplexer of all
  // lanes in front of every entry.
  localparam COLUMN_WIDTH = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer COLUMNS = 1 << COLUMN_WIDTH;
  localparam integer ROWS = DEPTH / COLUMNS;
  localparam ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam RANK_WIDTH = COLUMN_WIDTH + 1;
  localparam integer FREE_LIMIT = DEPTH - ROOM;
  localparam integer ROW_LAST_VALUE = ROWS - 1;
  localparam [COUNT_WIDTH-1:0] ROOM_COUNT = FREE_LIMIT[COUNT_WIDTH-1:0];
  localparam [ROW_WIDTH-1:0] ROW_LAST = ROW_LAST_VALUE[ROW_WIDTH-1:0];
  localparam [ROW_WIDTH-1:0] ROW_ONE = 1;
  localparam [COLUMN_WIDTH-1:0] COLUMN_ONE = 1;

  wire [BANKS-1:0] bank_room;
  wire [BANKS-1:0] bank_empty;

  assign net_room  = &bank_room;
  assign net_empty = &bank_empty;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_WIDTH-1:0] BANK_INDEX = bank;

      reg     [       WIDTH-1:0] fifo_entry       [  0:DEPTH-1];
      reg     [COLUMN_WIDTH-1:0] write_column;
      reg     [   ROW_WIDTH-1:0] write_row;
      reg     [COLUMN_WIDTH-1:0] read_column;
      reg     [   ROW_WIDTH-1:0] read_row;
      reg     [ COUNT_WIDTH-1:0] entry_count;
      reg     [       LANES-1:0] lane_hit;
      reg     [  RANK_WIDTH-1:0] lane_rank        [  0:LANES-1];
      reg     [  RANK_WIDTH-1:0] prefix           [  0:LANES-1];
      reg     [  RANK_WIDTH-1:0] prefix_next      [  0:LANES-1];
      reg     [COLUMN_WIDTH-1:0] lane_column      [  0:LANES-1];
      reg     [  RANK_WIDTH-1:0] push_count;
      reg     [     COLUMNS-1:0] column_write;
      reg     [       WIDTH-1:0] column_data      [0:COLUMNS-1];
      reg     [   ROW_WIDTH-1:0] column_row       [0:COLUMNS-1];
      reg     [  COLUMN_WIDTH:0] write_column_sum;
      reg     [ COUNT_WIDTH-1:0] push_wide;
      wire                       pop;
      integer                    lane;
      integer                    span;
      integer                    column;
      integer                    column_lane;
      integer                    row;
      integer                    slot_column;

      // lanes for this FIFO, ranked by a parallel prefix count
      always @(*) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          lane_hit[lane] = in_valid[lane] && (in_bank[lane*BANK_WIDTH+:BANK_WIDTH] == BANK_INDEX);
          prefix[lane]   = {{(RANK_WIDTH - 1) {1'b0}}, lane_hit[lane]};
        end
        for (span = 1; span < LANES; span = span * 2) begin
          for (lane = 0; lane < LANES; lane = lane + 1) begin
            prefix_next[lane] = (lane >= span) ? prefix[lane] + prefix[lane-span] : prefix[lane];
          end
          for (lane = 0; lane < LANES; lane = lane + 1) begin
            prefix[lane] = prefix_next[lane];
          end
        end
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          lane_rank[lane]   = prefix[lane] - {{(RANK_WIDTH - 1) {1'b0}}, lane_hit[lane]};
          lane_column[lane] = write_column + lane_rank[lane][COLUMN_WIDTH-1:0];
        end
        push_count = prefix[LANES-1];
      end

      // one lane per column, and the row of the column's first slot at or
      // after the write pointer
      always @(*) begin
        for (column = 0; column < COLUMNS; column = column + 1) begin
          column_write[column] = 1'b0;
          column_data[column]  = {WIDTH{1'b0}};
          for (column_lane = 0; column_lane < LANES; column_lane = column_lane + 1) begin
            if (lane_hit[column_lane] &&
                (lane_column[column_lane] == column[COLUMN_WIDTH-1:0])) begin
              column_write[column] = 1'b1;
              column_data[column]  = column_data[column] | in_data[column_lane*WIDTH+:WIDTH];
            end
          end
          column_row[column] = write_row;
          if (column[COLUMN_WIDTH-1:0] < write_column) begin
            column_row[column] = (write_row == ROW_LAST) ? {ROW_WIDTH{1'b0}} : write_row + ROW_ONE;
          end
        end
      end

      assign pop = (entry_count != {COUNT_WIDTH{1'b0}});

      always @(*) begin
        write_column_sum = {1'b0, write_column} + push_count;
        push_wide = {COUNT_WIDTH{1'b0}};
        push_wide[RANK_WIDTH-1:0] = push_count;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          entry_count  <= {COUNT_WIDTH{1'b0}};
          write_column <= {COLUMN_WIDTH{1'b0}};
          write_row    <= {ROW_WIDTH{1'b0}};
          read_column  <= {COLUMN_WIDTH{1'b0}};
          read_row     <= {ROW_WIDTH{1'b0}};
        end else begin
          entry_count  <= entry_count + push_wide - {{(COUNT_WIDTH - 1) {1'b0}}, pop};
          write_column <= write_column_sum[COLUMN_WIDTH-1:0];
          if (write_column_sum[COLUMN_WIDTH]) begin
            write_row <= (write_row == ROW_LAST) ? {ROW_WIDTH{1'b0}} : write_row + ROW_ONE;
          end
          if (pop) begin
            read_column <= read_column + COLUMN_ONE;
            if (read_column == {COLUMN_WIDTH{1'b1}}) begin
              read_row <= (read_row == ROW_LAST) ? {ROW_WIDTH{1'b0}} : read_row + ROW_ONE;
            end
          end
        end
      end

      always @(posedge clk) begin
        for (row = 0; row < ROWS; row = row + 1) begin
          for (slot_column = 0; slot_column < COLUMNS; slot_column = slot_column + 1) begin
            if (column_write[slot_column] && (column_row[slot_column] == row[ROW_WIDTH-1:0])) begin
              fifo_entry[row*COLUMNS+slot_column] <= column_data[slot_column];
            end
          end
        end
      end

      // a single row has no row bits in the slot index
      if (ROWS > 1) begin : g_rows
        assign out_data[bank*WIDTH+:WIDTH] = fifo_entry[{read_row, read_column}];
      end else begin : g_row
        assign out_data[bank*WIDTH+:WIDTH] = fifo_entry[read_column];
      end

      assign out_valid[bank]  = pop;
      assign bank_room[bank]  = (entry_count <= ROOM_COUNT);
      assign bank_empty[bank] = !pop;
    end
  endgenerate

endmodule
