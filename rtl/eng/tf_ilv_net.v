// Write network of the interleaver. Every lane can send one entry per cycle to
// any bank, and each bank has its own FIFO that takes up to LANES entries in a
// cycle and hands out one, which the bank writes in the same cycle. A lane's
// entry lands behind the earlier lanes of the same cycle, so every bank sees
// its entries in lane order. DEPTH must be a power of two because the
// pointers wrap freely, and at least LANES rounded up to a power of two.
module tf_ilv_net #(
    parameter LANES = 8,
    parameter BANKS = 8,
    parameter BANK_WIDTH = 3,
    parameter WIDTH = 8,
    parameter DEPTH = 32,
    parameter ROOM = 16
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

  localparam POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam integer FREE_LIMIT = DEPTH - ROOM;
  localparam [COUNT_WIDTH-1:0] ROOM_COUNT = FREE_LIMIT[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] COUNT_ONE = 1;

  // The entries of one cycle take consecutive slots, so with the FIFO seen as
  // COLUMNS interleaved columns (slot modulo COLUMNS) no column gets two of
  // them. Each column then has one write port fed by one lane multiplexer,
  // where a FIFO written by every lane at any slot needs a multiplexer of all
  // lanes in front of every entry.
  localparam integer COLUMNS = (LANES > 1) ? (1 << $clog2(LANES)) : 1;
  localparam integer COLUMN_LAST = COLUMNS - 1;
  localparam [POINTER_WIDTH-1:0] COLUMN_MASK = COLUMN_LAST[POINTER_WIDTH-1:0];
  localparam [POINTER_WIDTH-1:0] COLUMN_STEP = COLUMNS[POINTER_WIDTH-1:0];

  wire [BANKS-1:0] bank_room;
  wire [BANKS-1:0] bank_empty;

  assign net_room  = &bank_room;
  assign net_empty = &bank_empty;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_WIDTH-1:0] BANK_INDEX = bank;

      reg     [        WIDTH-1:0] fifo_entry    [  0:DEPTH-1];
      reg     [POINTER_WIDTH-1:0] write_pointer;
      reg     [POINTER_WIDTH-1:0] read_pointer;
      reg     [  COUNT_WIDTH-1:0] entry_count;
      reg     [        LANES-1:0] lane_hit;
      reg     [POINTER_WIDTH-1:0] lane_column   [  0:LANES-1];
      reg     [  COUNT_WIDTH-1:0] push_count;
      reg     [      COLUMNS-1:0] column_write;
      reg     [        WIDTH-1:0] column_data   [0:COLUMNS-1];
      reg     [POINTER_WIDTH-1:0] column_slot   [0:COLUMNS-1];
      wire                        pop;
      integer                     lane;
      integer                     column;
      integer                     column_lane;
      integer                     slot;

      // lanes for this bank and their columns behind the write pointer
      always @(*) begin
        push_count = {COUNT_WIDTH{1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          lane_hit[lane] = in_valid[lane] && (in_bank[lane*BANK_WIDTH+:BANK_WIDTH] == BANK_INDEX);
          lane_column[lane] = (write_pointer + push_count[POINTER_WIDTH-1:0]) & COLUMN_MASK;
          if (lane_hit[lane]) begin
            push_count = push_count + COUNT_ONE;
          end
        end
      end

      // one lane per column, and the first slot of the column at or after
      // the write pointer
      always @(*) begin
        for (column = 0; column < COLUMNS; column = column + 1) begin
          column_write[column] = 1'b0;
          column_data[column]  = {WIDTH{1'b0}};
          for (column_lane = 0; column_lane < LANES; column_lane = column_lane + 1) begin
            if (lane_hit[column_lane] &&
                (lane_column[column_lane] == column[POINTER_WIDTH-1:0])) begin
              column_write[column] = 1'b1;
              column_data[column]  = column_data[column] | in_data[column_lane*WIDTH+:WIDTH];
            end
          end
          column_slot[column] = ((write_pointer & ~COLUMN_MASK) | column[POINTER_WIDTH-1:0]) +
              (((write_pointer & COLUMN_MASK) > column[POINTER_WIDTH-1:0]) ? COLUMN_STEP :
              {POINTER_WIDTH{1'b0}});
        end
      end

      assign pop = (entry_count != {COUNT_WIDTH{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          entry_count   <= {COUNT_WIDTH{1'b0}};
          write_pointer <= {POINTER_WIDTH{1'b0}};
          read_pointer  <= {POINTER_WIDTH{1'b0}};
        end else begin
          entry_count   <= entry_count + push_count - {{(COUNT_WIDTH - 1) {1'b0}}, pop};
          write_pointer <= write_pointer + push_count[POINTER_WIDTH-1:0];
          if (pop) begin
            read_pointer <= read_pointer + {{(POINTER_WIDTH - 1) {1'b0}}, 1'b1};
          end
        end
      end

      always @(posedge clk) begin
        for (slot = 0; slot < DEPTH; slot = slot + 1) begin
          if (column_write[slot%COLUMNS] && (column_slot[slot%COLUMNS] == slot[POINTER_WIDTH-1:0])) begin
            fifo_entry[slot] <= column_data[slot%COLUMNS];
          end
        end
      end

      assign out_valid[bank] = pop;
      assign out_data[bank*WIDTH+:WIDTH] = fifo_entry[read_pointer];
      assign bank_room[bank] = (entry_count <= ROOM_COUNT);
      assign bank_empty[bank] = !pop;
    end
  endgenerate

endmodule
