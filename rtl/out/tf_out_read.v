// We read the held result buffer of one engine, 16 LLRs and 64 hard
// decisions a cycle, and write it into the row ring for tf_out_write. The
// LLRs of each sub-block are gathered into 64-bit words, and the export is cut
// into tiles that hold one run of rows per sub-block. The engine is released
// as soon as the last read has returned.
module tf_out_read #(
    parameter ENGINES = 4,
    parameter RING_ADDR_WIDTH = 8
) (
    input clk,
    input rst_n,

    // job from tf_out
    input             read_start,
    input      [ 1:0] read_engine,
    input      [10:0] read_bytes,
    input             read_export,
    output reg        read_busy,
    output            read_release,
    output reg        read_hard_done,
    output reg [ 2:0] read_tiles_done,

    // engine result buffers
    output [            7:0] res_hard_addr,
    input  [ ENGINES*64-1:0] res_hard_data,
    output [            9:0] res_llr_addr,
    input  [ENGINES*128-1:0] res_llr_data,

    // row ring
    input  [    RING_ADDR_WIDTH:0] ring_free,
    output                         ring_write_enable,
    output [4*RING_ADDR_WIDTH-1:0] ring_write_address,
    output [                255:0] ring_write_data
);

  `include "tf_defs.vh"

  localparam LANES = 4;
  localparam LANE_WIDTH = 64;
  localparam ROW_BYTES = LANES * LANE_WIDTH / 8;
  localparam TILE_STEPS = TF_OUT_TILE_STEPS;
  localparam TILE_PAIR_WIDTH = $clog2(TILE_STEPS / 2);
  localparam TILE_ROW_WIDTH = $clog2(TILE_STEPS / ROW_BYTES);
  localparam SEGMENT_ROWS_WIDTH = TILE_ROW_WIDTH + 1;
  localparam POINTER_WIDTH = RING_ADDR_WIDTH + 1;
  localparam [POINTER_WIDTH-1:0] RING_ROWS = TF_OUT_RING_ROWS;
  localparam [10:0] TILE_STEPS_COUNT = TILE_STEPS;

  integer sub_block;

  // current job
  reg [1:0] job_engine;
  reg [10:0] job_bytes;
  reg job_released;

  wire [7:0] hard_word_last = job_bytes[10:3] + {7'd0, job_bytes[2:0] != 3'd0} - 8'd1;
  wire [5:0] hard_rows = job_bytes[10:5] + {5'd0, job_bytes[4:0] != 5'd0};

  // ring allocation, hard region first
  reg [POINTER_WIDTH-1:0] ring_allocated;
  wire [POINTER_WIDTH-1:0] ring_used = ring_allocated - ring_free;
  wire [POINTER_WIDTH-1:0] ring_room = RING_ROWS - ring_used;

  // hard region
  reg hard_allocated;
  reg [RING_ADDR_WIDTH-1:0] hard_base;
  reg [7:0] hard_word;
  reg hard_reads_done;

  // current tile
  reg tile_allocated;
  reg [RING_ADDR_WIDTH-1:0] tile_base;
  reg [SEGMENT_ROWS_WIDTH-1:0] tile_rows;
  reg [TILE_PAIR_WIDTH-1:0] tile_pair;
  reg [TILE_PAIR_WIDTH-1:0] tile_pair_last;
  reg [10:0] tile_steps_left;
  reg [9:0] llr_pair;
  reg llr_reads_done;

  // next tile size
  wire [8:0] next_tile_steps = (tile_steps_left >= TILE_STEPS_COUNT) ? TILE_STEPS_COUNT[8:0] :
      tile_steps_left[8:0];
  wire [SEGMENT_ROWS_WIDTH-1:0] next_tile_rows = next_tile_steps[8:5] +
      {{(SEGMENT_ROWS_WIDTH - 1) {1'b0}}, next_tile_steps[4:0] != 5'd0};
  wire [TILE_PAIR_WIDTH-1:0] next_tile_pair_last = next_tile_steps[TILE_PAIR_WIDTH:1] +
      {{(TILE_PAIR_WIDTH - 1) {1'b0}}, next_tile_steps[0]} - 1'b1;
  wire [POINTER_WIDTH-1:0] next_tile_ring_rows = {
    {(POINTER_WIDTH - SEGMENT_ROWS_WIDTH - 3) {1'b0}}, next_tile_rows, 3'd0
  };

  // gathered words and rows
  reg [LANE_WIDTH-1:0] llr_collect[0:TF_MAP_UNITS-1];
  reg [LANES*LANE_WIDTH-1:0] hold_data_low;
  reg [LANES*LANE_WIDTH-1:0] hold_data_high;
  reg [LANES*RING_ADDR_WIDTH-1:0] hold_address_low;
  reg [LANES*RING_ADDR_WIDTH-1:0] hold_address_high;
  reg hold_valid_low;
  reg hold_valid_high;
  reg hold_tile_end;

  reg [3*LANE_WIDTH-1:0] hard_lower;
  reg [LANES*LANE_WIDTH-1:0] hard_row_data;
  reg [RING_ADDR_WIDTH-1:0] hard_row_address;
  reg hard_row_valid;
  reg hard_row_last;

  // reads in flight
  reg llr_valid_s1;
  reg llr_word_end_s1;
  reg llr_tile_end_s1;
  reg [1:0] llr_slot_s1;
  reg [1:0] llr_word_s1;
  reg [LANES*RING_ADDR_WIDTH-1:0] llr_address_low_s1;
  reg [LANES*RING_ADDR_WIDTH-1:0] llr_address_high_s1;
  reg hard_valid_s1;
  reg hard_word_end_s1;
  reg hard_last_s1;
  reg [1:0] hard_lane_s1;
  reg [RING_ADDR_WIDTH-1:0] hard_address_s1;

  // ring write priority
  wire write_low = hold_valid_low;
  wire write_high = !hold_valid_low && hold_valid_high;
  wire write_hard = !hold_valid_low && !hold_valid_high && hard_row_valid;

  // LLR reads. A read that ends a word waits only while the word end before
  // it is still in flight. The hold drains in the two cycles after it is
  // loaded, because its writes go ahead of the hard rows.
  wire llr_tile_end = (tile_pair == tile_pair_last);
  wire llr_word_end = (tile_pair[1:0] == 2'd3) || llr_tile_end;
  wire hold_room = !(llr_valid_s1 && llr_word_end_s1);
  wire llr_read = read_busy && tile_allocated && (!llr_word_end || hold_room);

  // hard reads, four words to a row
  wire hard_word_end = (hard_word[1:0] == 2'd3) || (hard_word == hard_word_last);
  wire hard_room = (!hard_row_valid || write_hard) && !(hard_valid_s1 && hard_word_end_s1);
  wire hard_read = read_busy && hard_allocated && !hard_reads_done && (!hard_word_end || hard_room);

  // ring space
  wire hard_allocate = read_busy && !hard_allocated && (ring_room >= {{(POINTER_WIDTH - 6) {1'b0}}, hard_rows});

  // We take the next tile during the last pair read of the current one to
  // keep the LLR reads back to back.
  wire tile_allocate = read_busy && hard_allocated && (tile_steps_left != 11'd0) &&
      (!tile_allocated || (llr_read && llr_tile_end)) &&
      (ring_room >= next_tile_ring_rows);

  assign res_hard_addr = hard_word;
  assign res_llr_addr  = llr_pair;

  // Ring rows of the word being read. Word q of a row of sub-block j is
  // placed in lane (q + j) mod 4, which spreads the four sub-blocks of each
  // half over the four lanes.
  wire [1:0] llr_word = tile_pair[3:2];
  wire [TILE_ROW_WIDTH-1:0] llr_row = tile_pair[TILE_PAIR_WIDTH-1:4];
  wire [RING_ADDR_WIDTH-1:0] segment_offset[0:LANES-1];
  wire [LANES*RING_ADDR_WIDTH-1:0] llr_address_low;
  wire [LANES*RING_ADDR_WIDTH-1:0] llr_address_high;

  assign segment_offset[0] = {RING_ADDR_WIDTH{1'b0}};
  assign segment_offset[1] = {{(RING_ADDR_WIDTH - SEGMENT_ROWS_WIDTH) {1'b0}}, tile_rows};
  assign segment_offset[2] = {{(RING_ADDR_WIDTH - SEGMENT_ROWS_WIDTH - 1) {1'b0}}, tile_rows, 1'b0};
  assign segment_offset[3] = segment_offset[2] + segment_offset[1];

  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin : g_address
      localparam [1:0] LANE = lane_index;
      wire [1:0] lane_sub_block = LANE - llr_word;
      wire [RING_ADDR_WIDTH-1:0] low = tile_base + segment_offset[lane_sub_block] +
          {{(RING_ADDR_WIDTH - TILE_ROW_WIDTH) {1'b0}}, llr_row};

      assign llr_address_low[RING_ADDR_WIDTH*lane_index+:RING_ADDR_WIDTH] = low;
      assign llr_address_high[RING_ADDR_WIDTH*lane_index+:RING_ADDR_WIDTH] = low +
          {segment_offset[2][RING_ADDR_WIDTH-2:0], 1'b0};
    end
  endgenerate

  // arriving pair into the words
  wire [               127:0] llr_data_s1 = res_llr_data[128*job_engine+:128];
  wire [                63:0] hard_data_s1 = res_hard_data[64*job_engine+:64];
  wire [      LANE_WIDTH-1:0] llr_word_data                                   [0:TF_MAP_UNITS-1];
  wire [LANES*LANE_WIDTH-1:0] hold_next_low;
  wire [LANES*LANE_WIDTH-1:0] hold_next_high;
  wire [    LANE_WIDTH*4-1:0] hard_row_next;

  genvar sub_block_index;
  genvar slot;
  generate
    for (
        sub_block_index = 0; sub_block_index < TF_MAP_UNITS; sub_block_index = sub_block_index + 1
    ) begin : g_word
      wire [15:0] pair_bytes = {
        llr_data_s1[64+8*sub_block_index+:8], llr_data_s1[8*sub_block_index+:8]
      };

      for (slot = 0; slot < 4; slot = slot + 1) begin : g_slot
        assign llr_word_data[sub_block_index][16*slot+:16] = (llr_slot_s1 == slot) ? pair_bytes :
            llr_collect[sub_block_index][16*slot+:16];
      end
    end

    // words to their lanes
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin : g_hold
      localparam [1:0] LANE = lane_index;
      wire [1:0] lane_sub_block = LANE - llr_word_s1;

      assign hold_next_low[LANE_WIDTH*lane_index+:LANE_WIDTH] = llr_word_data[{
        1'b0, lane_sub_block
      }];
      assign hold_next_high[LANE_WIDTH*lane_index+:LANE_WIDTH] = llr_word_data[{
        1'b1, lane_sub_block
      }];
    end

    // hard row assembly
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin : g_hard_lane
      if (lane_index == LANES - 1) begin : g_top
        assign hard_row_next[LANE_WIDTH*lane_index+:LANE_WIDTH] = hard_data_s1;
      end else begin : g_lower
        assign hard_row_next[LANE_WIDTH*lane_index+:LANE_WIDTH] = (hard_lane_s1 == lane_index) ?
            hard_data_s1 : hard_lower[LANE_WIDTH*lane_index+:LANE_WIDTH];
      end
    end
  endgenerate

  // ring write
  assign ring_write_enable = write_low || write_high || write_hard;
  assign ring_write_data = write_low ? hold_data_low : write_high ? hold_data_high : hard_row_data;
  assign ring_write_address = write_low ? hold_address_low : write_high ? hold_address_high :
      {LANES{hard_row_address}};

  // release after the last read
  wire reads_done = hard_reads_done && llr_reads_done && !hard_valid_s1 && !llr_valid_s1;
  assign read_release = read_busy && !job_released && reads_done;

  // idle after the last ring write
  wire read_finish = read_busy && job_released && !hold_valid_low && !hold_valid_high &&
      !hard_row_valid;

  // sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy <= 1'b0;
      read_hard_done <= 1'b0;
      read_tiles_done <= 3'd0;
      job_engine <= 2'd0;
      job_bytes <= 11'd0;
      job_released <= 1'b0;
      ring_allocated <= {POINTER_WIDTH{1'b0}};
      hard_allocated <= 1'b0;
      hard_base <= {RING_ADDR_WIDTH{1'b0}};
      hard_word <= 8'd0;
      hard_reads_done <= 1'b0;
      tile_allocated <= 1'b0;
      tile_base <= {RING_ADDR_WIDTH{1'b0}};
      tile_rows <= {SEGMENT_ROWS_WIDTH{1'b0}};
      tile_pair <= {TILE_PAIR_WIDTH{1'b0}};
      tile_pair_last <= {TILE_PAIR_WIDTH{1'b0}};
      tile_steps_left <= 11'd0;
      llr_pair <= 10'd0;
      llr_reads_done <= 1'b0;
      hold_valid_low <= 1'b0;
      hold_valid_high <= 1'b0;
      hold_tile_end <= 1'b0;
      hard_row_valid <= 1'b0;
      hard_row_last <= 1'b0;
      llr_valid_s1 <= 1'b0;
      llr_word_end_s1 <= 1'b0;
      llr_tile_end_s1 <= 1'b0;
      hard_valid_s1 <= 1'b0;
      hard_word_end_s1 <= 1'b0;
      hard_last_s1 <= 1'b0;
    end else begin
      // reads in flight
      llr_valid_s1 <= llr_read;
      llr_word_end_s1 <= llr_read && llr_word_end;
      llr_tile_end_s1 <= llr_read && llr_tile_end;
      hard_valid_s1 <= hard_read;
      hard_word_end_s1 <= hard_read && hard_word_end;
      hard_last_s1 <= hard_read && (hard_word == hard_word_last);

      // job start
      if (read_start) begin
        read_busy <= 1'b1;
        read_hard_done <= 1'b0;
        read_tiles_done <= 3'd0;
        job_engine <= read_engine;
        job_bytes <= read_bytes;
        job_released <= 1'b0;
        hard_allocated <= 1'b0;
        hard_word <= 8'd0;
        hard_reads_done <= 1'b0;
        tile_allocated <= 1'b0;
        tile_pair <= {TILE_PAIR_WIDTH{1'b0}};
        tile_steps_left <= read_export ? read_bytes : 11'd0;
        llr_pair <= 10'd0;
        llr_reads_done <= !read_export;
      end

      // hard region
      if (hard_allocate) begin
        hard_allocated <= 1'b1;
        hard_base <= ring_allocated[RING_ADDR_WIDTH-1:0];
        ring_allocated <= ring_allocated + {{(POINTER_WIDTH - 6) {1'b0}}, hard_rows};
      end

      // hard reads
      if (hard_read) begin
        hard_word <= hard_word + 8'd1;
        if (hard_word == hard_word_last) begin
          hard_reads_done <= 1'b1;
        end
      end

      // LLR reads
      if (llr_read) begin
        llr_pair  <= llr_pair + 10'd1;
        tile_pair <= tile_pair + 1'b1;
        if (llr_tile_end) begin
          tile_allocated <= 1'b0;
          tile_pair <= {TILE_PAIR_WIDTH{1'b0}};
          // Return to pair 0 after the last pair. The engine enables its LLR
          // RAMs at this address in every cycle in which it holds a result,
          // and the address must stay below the RAM depth.
          if (tile_steps_left == 11'd0) begin
            llr_pair <= 10'd0;
            llr_reads_done <= 1'b1;
          end
        end
      end

      // next tile
      if (tile_allocate) begin
        tile_allocated <= 1'b1;
        tile_base <= ring_allocated[RING_ADDR_WIDTH-1:0];
        tile_rows <= next_tile_rows;
        tile_pair_last <= next_tile_pair_last;
        ring_allocated <= ring_allocated + next_tile_ring_rows;
        tile_steps_left <= tile_steps_left - {2'd0, next_tile_steps};
      end

      // word hold
      if (write_high && hold_tile_end) begin
        read_tiles_done <= read_tiles_done + 3'd1;
      end

      if (llr_word_end_s1) begin
        hold_valid_low  <= 1'b1;
        hold_valid_high <= 1'b1;
        hold_tile_end   <= llr_tile_end_s1;
      end else if (write_low) begin
        hold_valid_low <= 1'b0;
      end else if (write_high) begin
        hold_valid_high <= 1'b0;
      end

      // hard row
      if (write_hard && hard_row_last) begin
        read_hard_done <= 1'b1;
      end

      if (hard_word_end_s1) begin
        hard_row_valid <= 1'b1;
        hard_row_last  <= hard_last_s1;
      end else if (write_hard) begin
        hard_row_valid <= 1'b0;
      end

      // release and finish
      if (read_release) begin
        job_released <= 1'b1;
      end

      if (read_finish) begin
        read_busy <= 1'b0;
      end
    end
  end

  // gathered data, no reset
  always @(posedge clk) begin
    // LLR words
    if (llr_valid_s1 && !llr_word_end_s1) begin
      for (sub_block = 0; sub_block < TF_MAP_UNITS; sub_block = sub_block + 1) begin
        llr_collect[sub_block] <= llr_word_data[sub_block];
      end
    end

    // word hold
    if (llr_word_end_s1) begin
      hold_data_low <= hold_next_low;
      hold_data_high <= hold_next_high;
      hold_address_low <= llr_address_low_s1;
      hold_address_high <= llr_address_high_s1;
    end

    // read stage
    if (llr_read) begin
      llr_slot_s1 <= tile_pair[1:0];
      llr_word_s1 <= llr_word;
      llr_address_low_s1 <= llr_address_low;
      llr_address_high_s1 <= llr_address_high;
    end

    if (hard_read) begin
      hard_lane_s1 <= hard_word[1:0];
      hard_address_s1 <= hard_base + {{(RING_ADDR_WIDTH - 6) {1'b0}}, hard_word[7:2]};
    end

    // hard row
    if (hard_valid_s1 && !hard_word_end_s1) begin
      hard_lower <= hard_row_next[3*LANE_WIDTH-1:0];
    end

    if (hard_word_end_s1) begin
      hard_row_data <= hard_row_next;
      hard_row_address <= hard_address_s1;
    end
  end

endmodule
