// We walk the write requests of one job at a time, the hard decisions first
// and then eight segments per export tile, as soon as their rows are in the
// ring. The beats of the issued requests are streamed from the ring, each row
// rotated to its byte offset in memory. A request found stopped is dropped
// and its rows are freed without being read.
module tf_out_write #(
    parameter RING_ADDR_WIDTH = 8
) (
    input clk,
    input rst_n,

    // job from tf_out
    input         job_valid,
    input         job_data,
    input         job_export,
    input  [10:0] job_bytes,
    input  [34:0] job_hard_base,
    input  [34:0] job_llr_base,
    input  [ 2:0] job_queue,
    input         job_stop,
    input         job_current,
    input         job_hard_done,
    input  [ 2:0] job_tiles_done,
    output        job_skip,
    output        job_done,

    // DMA client write port
    output         out_wr_req_valid,
    input          dma_wr_req_ready,
    output [  2:0] out_wr_req_queue,
    output         out_wr_req_region,
    output [ 39:0] out_wr_req_addr,
    output [ 11:0] out_wr_req_beats,
    output         out_wr_valid,
    input          dma_wr_ready,
    output [255:0] out_wr_data,
    output [ 31:0] out_wr_strb,
    output         out_wr_last,

    // row ring
    output reg [  RING_ADDR_WIDTH:0] ring_free,
    output                           ring_read_enable,
    output     [RING_ADDR_WIDTH-1:0] ring_read_address,
    input      [              255:0] ring_read_data
);

  `include "tf_defs.vh"

  // the stream FIFO's count is left open
  /* verilator lint_off PINCONNECTEMPTY */

  localparam POINTER_WIDTH = RING_ADDR_WIDTH + 1;
  localparam [10:0] TILE_STEPS = TF_OUT_TILE_STEPS;
  localparam STREAM_WIDTH = 25;
  localparam STREAM_DEPTH = 4;
  localparam BEAT_WIDTH = TF_AXI_DATA_WIDTH + TF_AXI_STRB_WIDTH + 1;
  localparam BEAT_DEPTH = 4;
  localparam BEAT_COUNT_WIDTH = 3;

  // walk states
  localparam [1:0] WALK_IDLE = 2'd0;
  localparam [1:0] WALK_HARD = 2'd1;
  localparam [1:0] WALK_SEGMENT = 2'd2;
  localparam [1:0] WALK_END = 2'd3;

  reg [1:0] walk_state;
  reg [2:0] walk_tile;
  reg [2:0] walk_sub_block;
  reg [13:0] walk_offset;
  reg [10:0] walk_tile_offset;
  reg [8:0] walk_tile_steps;

  // next tile
  wire [10:0] tile_offset_next = walk_tile_offset + TILE_STEPS;
  wire [10:0] steps_left_next = job_bytes - tile_offset_next;
  wire [ 8:0] tile_steps_next = (steps_left_next >= TILE_STEPS) ? TILE_STEPS[8:0] :
      steps_left_next[8:0];
  wire [8:0] tile_steps_first = (job_bytes >= TILE_STEPS) ? TILE_STEPS[8:0] : job_bytes[8:0];
  wire tile_last = (job_bytes - walk_tile_offset) <= TILE_STEPS;

  // request at the walk position
  wire walk_hard = (walk_state == WALK_HARD);
  wire [10:0] command_bytes = walk_hard ? job_bytes : {2'd0, walk_tile_steps};
  wire [13:0] command_offset = walk_hard ? 14'd0 : walk_offset;
  wire [34:0] command_base = walk_hard ? job_hard_base : job_llr_base;
  wire [4:0] command_shift = command_offset[4:0];
  wire [10:0] command_end = {6'd0, command_shift} + command_bytes;
  wire [5:0] command_rows = command_bytes[10:5] + {5'd0, command_bytes[4:0] != 5'd0};
  wire [5:0] command_beats = command_end[10:5] + {5'd0, command_end[4:0] != 5'd0};
  wire [1:0] command_rotation = walk_hard ? 2'd0 : walk_sub_block[1:0];
  wire command_ready = !job_current || (walk_hard ? job_hard_done : (job_tiles_done > walk_tile));

  // request register
  reg request_valid;
  reg [34:0] request_beat_address;
  reg [5:0] request_beats;
  reg [2:0] request_queue;
  wire request_take = request_valid && dma_wr_req_ready;

  // stream of issued requests
  wire stream_in_ready;
  wire stream_out_valid;
  wire [STREAM_WIDTH-1:0] stream_out_data;
  wire stream_pop;

  wire issue = ((walk_state == WALK_HARD) || (walk_state == WALK_SEGMENT)) && command_ready &&
      stream_in_ready && (!request_valid || request_take);

  // job handshake
  assign job_skip = issue && job_stop;
  assign job_done = (walk_state == WALK_END) && !request_valid;

  // DMA request
  assign out_wr_req_valid = request_valid;
  assign out_wr_req_queue = request_queue;
  assign out_wr_req_region = TF_DMA_REGION_WINDOW;
  assign out_wr_req_addr = {request_beat_address, 5'd0};
  assign out_wr_req_beats = {6'd0, request_beats};

  // request register and walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state <= WALK_IDLE;
      walk_tile <= 3'd0;
      walk_sub_block <= 3'd0;
      walk_offset <= 14'd0;
      walk_tile_offset <= 11'd0;
      walk_tile_steps <= 9'd0;

      request_valid <= 1'b0;
      request_beat_address <= 35'd0;
      request_beats <= 6'd0;
      request_queue <= 3'd0;
    end else begin
      if (issue && !job_stop) begin
        request_valid <= 1'b1;
        request_beat_address <= command_base + {26'd0, command_offset[13:5]};
        request_beats <= command_beats;
        request_queue <= job_queue;
      end else if (request_take) begin
        request_valid <= 1'b0;
      end

      // walk
      case (walk_state)
        WALK_IDLE: begin
          if (job_valid) begin
            walk_state <= job_data ? WALK_HARD : WALK_END;
          end
        end

        WALK_HARD: begin
          if (issue) begin
            walk_tile <= 3'd0;
            walk_sub_block <= 3'd0;
            walk_offset <= 14'd0;
            walk_tile_offset <= 11'd0;
            walk_tile_steps <= tile_steps_first;
            walk_state <= job_export ? WALK_SEGMENT : WALK_END;
          end
        end

        WALK_SEGMENT: begin
          if (issue) begin
            if (walk_sub_block != 3'd7) begin
              walk_sub_block <= walk_sub_block + 3'd1;
              walk_offset <= walk_offset + {3'd0, job_bytes};
            end else if (tile_last) begin
              walk_state <= WALK_END;
            end else begin
              walk_tile <= walk_tile + 3'd1;
              walk_sub_block <= 3'd0;
              walk_offset <= {3'd0, tile_offset_next};
              walk_tile_offset <= tile_offset_next;
              walk_tile_steps <= tile_steps_next;
            end
          end
        end

        default: begin
          if (!request_valid) begin
            walk_state <= WALK_IDLE;
          end
        end
      endcase
    end
  end

  // stream entry: skip, rows, shift, bytes, rotation
  wire [STREAM_WIDTH-1:0] stream_in_data = {
    job_stop, command_rows, command_shift, command_bytes, command_rotation
  };

  tf_fifo #(
      .WIDTH(STREAM_WIDTH),
      .DEPTH(STREAM_DEPTH)
  ) u_stream (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (issue),
      .in_ready (stream_in_ready),
      .in_data  (stream_in_data),
      .out_valid(stream_out_valid),
      .out_ready(stream_pop),
      .out_data (stream_out_data),
      .count    ()
  );

  wire stream_skip = stream_out_data[24];
  wire [5:0] stream_rows = stream_out_data[23:18];
  wire [4:0] stream_shift = stream_out_data[17:13];
  wire [10:0] stream_bytes = stream_out_data[12:2];
  wire [1:0] stream_rotation = stream_out_data[1:0];

  // beats of the head entry
  reg [5:0] beat_index;
  reg [11:0] beat_remaining;
  reg beat_valid_s1;
  reg beat_valid_s2;
  wire [BEAT_COUNT_WIDTH-1:0] beat_count;

  wire [11:0] remaining = (beat_index == 6'd0) ?
      ({7'd0, stream_shift} + {1'b0, stream_bytes}) : beat_remaining;
  wire [3:0] beats_reserved = {1'b0, beat_count} + {3'd0, beat_valid_s1} + {3'd0, beat_valid_s2};
  wire beat_room = beats_reserved < BEAT_DEPTH;
  wire beat_issue = stream_out_valid && !stream_skip && beat_room;
  wire beat_last = (remaining <= 12'd32);
  wire beat_read = beat_issue && (beat_index < stream_rows);

  // stream pop and ring read
  assign stream_pop = stream_out_valid && (stream_skip || (beat_issue && beat_last));
  assign ring_read_enable = beat_read;
  assign ring_read_address = ring_free[RING_ADDR_WIDTH-1:0];

  // byte strobes of the beat
  wire [ 4:0] strobe_low = (beat_index == 6'd0) ? stream_shift : 5'd0;
  wire [ 5:0] strobe_high = beat_last ? remaining[5:0] : 6'd32;
  wire [31:0] strobe_above = {32{1'b1}} << strobe_high;
  wire [31:0] beat_strobe = ({32{1'b1}} << strobe_low) & ~strobe_above;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_free <= {POINTER_WIDTH{1'b0}};
      beat_index <= 6'd0;
      beat_remaining <= 12'd0;
      beat_valid_s1 <= 1'b0;
      beat_valid_s2 <= 1'b0;
    end else begin
      beat_valid_s1 <= beat_issue;
      beat_valid_s2 <= beat_valid_s1;

      // rows freed
      if (stream_out_valid && stream_skip) begin
        ring_free <= ring_free + {{(POINTER_WIDTH - 6) {1'b0}}, stream_rows};
      end else if (beat_read) begin
        ring_free <= ring_free + 1'b1;
      end

      // beat position
      if (beat_issue) begin
        beat_index <= beat_last ? 6'd0 : beat_index + 6'd1;
        beat_remaining <= remaining - 12'd32;
      end
    end
  end

  // Row rotation. Byte x of sub-block j sits at byte (x + 8j) mod 32 of its
  // ring row and goes to byte (x + shift) mod 32 of the beat.
  reg [31:0] strobe_s1;
  reg last_s1;
  reg [4:0] shift_s1;
  reg [4:0] rotate_s1;
  reg [31:0] strobe_s2;
  reg last_s2;
  reg [4:0] shift_s2;
  reg [255:0] row_current;
  reg [255:0] row_previous;

  wire [511:0] row_twice = {ring_read_data, ring_read_data};
  wire [255:0] row_rotated = row_twice[8*rotate_s1+:256];

  always @(posedge clk) begin
    if (beat_issue) begin
      strobe_s1 <= beat_strobe;
      last_s1   <= beat_last;
      shift_s1  <= stream_shift;
      rotate_s1 <= {stream_rotation, 3'd0} - stream_shift;
    end

    if (beat_valid_s1) begin
      strobe_s2 <= strobe_s1;
      last_s2 <= last_s1;
      shift_s2 <= shift_s1;
      row_current <= row_rotated;
      row_previous <= row_current;
    end
  end

  // bytes below the shift come from the previous row
  wire [ 31:0] current_bytes = {32{1'b1}} << shift_s2;
  wire [255:0] beat_data;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < 32; byte_index = byte_index + 1) begin : g_byte
      assign beat_data[8*byte_index+:8] = current_bytes[byte_index] ?
          row_current[8*byte_index+:8] : row_previous[8*byte_index+:8];
    end
  endgenerate

  // Beat FIFO to the DMA. Room for the beats in flight is reserved at the
  // issue, so the ready is left unused here and read only by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire beat_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire beat_fifo_valid;
  wire [BEAT_WIDTH-1:0] beat_fifo_data;

  tf_fifo #(
      .WIDTH(BEAT_WIDTH),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (beat_valid_s2),
      .in_ready (beat_fifo_ready),
      .in_data  ({last_s2, strobe_s2, beat_data}),
      .out_valid(beat_fifo_valid),
      .out_ready(dma_wr_ready),
      .out_data (beat_fifo_data),
      .count    (beat_count)
  );

  // DMA beat
  assign out_wr_valid = beat_fifo_valid;
  assign out_wr_data  = beat_fifo_data[255:0];
  assign out_wr_strb  = beat_fifo_data[287:256];
  assign out_wr_last  = beat_fifo_data[288];

endmodule
