// Permutation check of a loaded interleaver table, eight entries a cycle.
// Lane j marks the entries pi(8t + j) in its own bitmap, which finds a repeat
// inside the lane at once. With every entry below K and no repeat in a lane,
// the table is a permutation exactly when the union of the lanes covers
// 0 ... K - 1, which the verify pass reads back while it clears the bitmaps.
module tf_enc_table (
    input              clk,
    input              rst_n,
    input              table_start,
    input      [ 13:0] table_k,
    input              table_stop,
    input              table_valid,
    input      [127:0] table_entries,
    input              table_verify,
    output             table_ready,
    output reg         table_fault,
    output reg         table_verified
);

  `include "tf_defs.vh"

  localparam LANES = 8;
  localparam ENTRY_WIDTH = 16;
  localparam WORD_WIDTH = 64;
  localparam WORD_BITS = 6;
  localparam DEPTH = TF_K_MAX / WORD_WIDTH;
  localparam ADDR_WIDTH = 8;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [ADDR_WIDTH-1:0] LAST_WORD = LAST_INDEX[ADDR_WIDTH-1:0];

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_CLEAR = 2'd1;
  localparam [1:0] STATE_CHECK = 2'd2;
  localparam [1:0] STATE_VERIFY = 2'd3;

  reg  [                 1:0] table_state;
  reg                         table_dirty;
  reg                         table_pending;
  reg  [      TF_K_WIDTH-1:0] table_k_q;
  reg  [      ADDR_WIDTH-1:0] clear_address;
  reg  [      ADDR_WIDTH-1:0] verify_address;
  reg  [      ADDR_WIDTH-1:0] verify_last;
  reg                         verify_read_s1;
  reg  [      ADDR_WIDTH-1:0] verify_address_s1;
  reg                         verify_final_s1;

  // read-modify-write pipeline of each lane
  reg  [           LANES-1:0] mark_valid_s1;
  reg  [LANES*ADDR_WIDTH-1:0] mark_address_s1;
  reg  [ LANES*WORD_BITS-1:0] mark_bit_s1;
  reg  [           LANES-1:0] mark_valid_s2;
  reg  [LANES*ADDR_WIDTH-1:0] mark_address_s2;
  reg  [LANES*WORD_WIDTH-1:0] mark_word_s2;

  wire [LANES*WORD_WIDTH-1:0] lane_read_data;
  wire [           LANES-1:0] lane_range_fault;
  wire [           LANES-1:0] lane_repeat_s1;
  wire [      WORD_WIDTH-1:0] verify_union;
  wire [      WORD_WIDTH-1:0] verify_expected;
  wire [    TF_K_WIDTH+1-1:0] verify_remaining;
  wire                        checking;
  wire                        last_verify_read;
  // K - 1 counts in words of the bitmap
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      TF_K_WIDTH-1:0] k_last;
  /* verilator lint_on UNUSEDSIGNAL */

  assign checking = (table_state == STATE_CHECK);
  assign table_ready = checking;
  assign k_last = table_k - 14'd1;
  assign last_verify_read = (verify_address == verify_last);

  // bits below K in the word
  assign verify_remaining = {1'b0, table_k_q} - {1'b0, verify_address_s1, {WORD_BITS{1'b0}}};
  assign verify_expected = (verify_remaining > WORD_WIDTH) ? {WORD_WIDTH{1'b1}} :
      ~({WORD_WIDTH{1'b1}} << verify_remaining[WORD_BITS:0]);

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [ENTRY_WIDTH-1:0] entry = table_entries[ENTRY_WIDTH*lane+:ENTRY_WIDTH];
      wire in_range = (entry < {2'b00, table_k_q});
      wire mark = checking && table_valid && in_range;
      // this entry's read met last cycle's write of the same word
      wire                   forward = mark_valid_s2[lane] &&
          (mark_address_s2[ADDR_WIDTH*lane+:ADDR_WIDTH] == mark_address_s1[ADDR_WIDTH*lane+:ADDR_WIDTH]);
      wire [ WORD_WIDTH-1:0] old_word = forward ? mark_word_s2[WORD_WIDTH*lane+:WORD_WIDTH] :
          lane_read_data[WORD_WIDTH*lane+:WORD_WIDTH];
      wire [ WORD_WIDTH-1:0] new_word = old_word |
          ({{(WORD_WIDTH - 1) {1'b0}}, 1'b1} << mark_bit_s1[WORD_BITS*lane+:WORD_BITS]);
      wire write_mark = mark_valid_s1[lane];
      wire write_clear = (table_state == STATE_CLEAR) || verify_read_s1;
      wire [ ADDR_WIDTH-1:0] write_address = (table_state == STATE_CLEAR) ? clear_address :
          (verify_read_s1 ? verify_address_s1 : mark_address_s1[ADDR_WIDTH*lane+:ADDR_WIDTH]);
      // A read of the word being written is left out, because the RAM has no
      // defined result for it and the forward above supplies the word.
      wire read_meets_write = write_mark &&
          (mark_address_s1[ADDR_WIDTH*lane+:ADDR_WIDTH] == entry[WORD_BITS+:ADDR_WIDTH]);
      wire read_enable = (mark && !read_meets_write) || (table_state == STATE_VERIFY);
      wire [ ADDR_WIDTH-1:0] read_address = (table_state == STATE_VERIFY) ? verify_address :
          entry[WORD_BITS+:ADDR_WIDTH];

      assign lane_range_fault[lane] = checking && table_valid && !in_range;
      assign lane_repeat_s1[lane] = mark_valid_s1[lane] &&
          old_word[mark_bit_s1[WORD_BITS*lane+:WORD_BITS]];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mark_valid_s1[lane] <= 1'b0;
          mark_valid_s2[lane] <= 1'b0;
        end else begin
          mark_valid_s1[lane] <= mark && !table_stop;
          mark_valid_s2[lane] <= mark_valid_s1[lane];
        end
      end

      always @(posedge clk) begin
        mark_address_s1[ADDR_WIDTH*lane+:ADDR_WIDTH] <= entry[WORD_BITS+:ADDR_WIDTH];
        mark_bit_s1[WORD_BITS*lane+:WORD_BITS] <= entry[WORD_BITS-1:0];
        mark_address_s2[ADDR_WIDTH*lane+:ADDR_WIDTH] <= mark_address_s1[ADDR_WIDTH*lane+:ADDR_WIDTH];
        mark_word_s2[WORD_WIDTH*lane+:WORD_WIDTH] <= new_word;
      end

      tf_ram_1r1w #(
          .WIDTH     (WORD_WIDTH),
          .DEPTH     (DEPTH),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_bitmap_ram (
          .clk          (clk),
          .rst_n        (rst_n),
          .write_enable (write_mark || write_clear),
          .write_address(write_address),
          .write_data   (write_clear ? {WORD_WIDTH{1'b0}} : new_word),
          .read_enable  (read_enable),
          .read_address (read_address),
          .read_data    (lane_read_data[WORD_WIDTH*lane+:WORD_WIDTH])
      );
    end
  endgenerate

  // union of the lanes
  function automatic [WORD_WIDTH-1:0] lane_union;
    input [LANES*WORD_WIDTH-1:0] words;
    integer index;
    begin
      lane_union = {WORD_WIDTH{1'b0}};
      for (index = 0; index < LANES; index = index + 1) begin
        lane_union = lane_union | words[WORD_WIDTH*index+:WORD_WIDTH];
      end
    end
  endfunction

  assign verify_union = lane_union(lane_read_data);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_state       <= STATE_IDLE;
      table_dirty       <= 1'b1;
      table_pending     <= 1'b0;
      table_k_q         <= {TF_K_WIDTH{1'b0}};
      clear_address     <= {ADDR_WIDTH{1'b0}};
      verify_address    <= {ADDR_WIDTH{1'b0}};
      verify_last       <= {ADDR_WIDTH{1'b0}};
      verify_read_s1    <= 1'b0;
      verify_address_s1 <= {ADDR_WIDTH{1'b0}};
      verify_final_s1   <= 1'b0;
      table_fault       <= 1'b0;
      table_verified    <= 1'b0;
    end else begin
      verify_read_s1    <= 1'b0;
      verify_final_s1   <= 1'b0;
      verify_address_s1 <= verify_address;

      // check and verify faults
      if (checking && (|lane_range_fault || |lane_repeat_s1)) begin
        table_fault <= 1'b1;
      end
      if (verify_read_s1 && ((verify_union & verify_expected) != verify_expected)) begin
        table_fault <= 1'b1;
      end
      if (verify_final_s1) begin
        table_verified <= 1'b1;
        table_dirty    <= 1'b0;
      end

      if (table_start) begin
        table_k_q      <= table_k;
        table_fault    <= 1'b0;
        table_verified <= 1'b0;
        verify_address <= {ADDR_WIDTH{1'b0}};
        verify_last    <= k_last[TF_K_WIDTH-1:WORD_BITS];
        table_pending  <= 1'b1;
      end else if (table_stop) begin
        table_pending <= 1'b0;
      end
      if (table_stop && (checking || table_state == STATE_VERIFY)) begin
        table_state <= STATE_IDLE;
        table_dirty <= 1'b1;
      end else begin
        case (table_state)
          // bitmaps left dirty by a reset or a stopped job are cleared at
          // once, and a job that starts meanwhile waits for the clear
          STATE_IDLE: begin
            clear_address <= {ADDR_WIDTH{1'b0}};
            if (table_dirty) begin
              table_state <= STATE_CLEAR;
            end else if (table_pending || table_start) begin
              table_pending <= 1'b0;
              table_state   <= STATE_CHECK;
            end
          end

          STATE_CLEAR: begin
            clear_address <= clear_address + 1'b1;
            if (clear_address == LAST_WORD) begin
              table_dirty <= 1'b0;
              table_state <= STATE_IDLE;
            end
          end

          // verify after the last marks
          STATE_CHECK: begin
            if (table_verify && mark_valid_s1 == {LANES{1'b0}} &&
                mark_valid_s2 == {LANES{1'b0}}) begin
              table_state <= STATE_VERIFY;
            end
          end

          STATE_VERIFY: begin
            verify_read_s1 <= 1'b1;
            verify_address <= verify_address + 1'b1;
            if (last_verify_read) begin
              verify_final_s1 <= 1'b1;
              table_state     <= STATE_IDLE;
            end
          end

          default: table_state <= STATE_IDLE;
        endcase
      end
    end
  end

endmodule
