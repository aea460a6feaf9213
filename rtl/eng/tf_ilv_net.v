// Write network of the interleaver. Every lane can send one entry per cycle to
// any bank, and each bank has its own FIFO that takes up to LANES entries in a
// cycle and hands out one, which the bank writes in the same cycle. A lane's
// entry lands behind the earlier lanes of the same cycle, so every bank sees
// its entries in lane order. DEPTH must be a power of two because the
// pointers wrap freely.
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

  wire [BANKS-1:0] bank_room;
  wire [BANKS-1:0] bank_empty;

  assign net_room  = &bank_room;
  assign net_empty = &bank_empty;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_WIDTH-1:0] BANK_INDEX = bank;

      reg     [        WIDTH-1:0] fifo_entry    [0:DEPTH-1];
      reg     [POINTER_WIDTH-1:0] write_pointer;
      reg     [POINTER_WIDTH-1:0] read_pointer;
      reg     [  COUNT_WIDTH-1:0] entry_count;
      reg     [        LANES-1:0] lane_hit;
      reg     [POINTER_WIDTH-1:0] lane_slot     [0:LANES-1];
      reg     [  COUNT_WIDTH-1:0] push_count;
      wire                        pop;
      integer                     lane;
      integer                     write_lane;

      // lanes for this bank and their slots behind the write pointer
      always @(*) begin
        push_count = {COUNT_WIDTH{1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          lane_hit[lane]  = in_valid[lane] && (in_bank[lane*BANK_WIDTH+:BANK_WIDTH] == BANK_INDEX);
          lane_slot[lane] = write_pointer + push_count[POINTER_WIDTH-1:0];
          if (lane_hit[lane]) begin
            push_count = push_count + COUNT_ONE;
          end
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
        for (write_lane = 0; write_lane < LANES; write_lane = write_lane + 1) begin
          if (lane_hit[write_lane]) begin
            fifo_entry[lane_slot[write_lane]] <= in_data[write_lane*WIDTH+:WIDTH];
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
