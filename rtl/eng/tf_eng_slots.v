// Two input slots of the engine. Word w of bank j holds steps 8w to 8w + 7 of
// sub-block j, and each bank of a slot is split into an even-word and an
// odd-word RAM. A pair of steps lies in one word or in two adjacent words of
// opposite parity, so every request is served by at most one read of each
// RAM, whatever the order of the requests. The tail entries are registers.
module tf_eng_slots (
    input clk,
    input rst_n,

    // load port
    input          load_valid,
    input          load_slot,
    input  [  2:0] load_bank,
    input  [  7:0] load_word,
    input  [191:0] load_data,
    input          load_tail_valid,
    input  [ 95:0] load_tail_data,
    output [ 95:0] slot_tail_0,
    output [ 95:0] slot_tail_1,

    // read side, stall as clock enable
    input              stall,
    input              read_slot,
    input              read_decoder,
    input              read_valid,
    input              read_pair,
    // the step alone decides every address
    /* verilator lint_off UNUSEDSIGNAL */
    input              read_segment,
    /* verilator lint_on UNUSEDSIGNAL */
    input      [ 10:0] read_step,
    output reg [127:0] slot_ls_s2,
    output reg [127:0] slot_lp_s2
);

  `include "tf_defs.vh"

  localparam LANES = 2;
  localparam HALF_WORDS = (TF_SUBBLOCK_MAX + 15) / 16;
  localparam HALF_AW = 7;
  localparam WORD_WIDTH = 192;
  localparam ENTRY_WIDTH = 24;

  // request stage
  wire [10:0] read_step_next = read_step + 11'd1;
  wire [7:0] read_word_0 = read_step[10:3];
  wire [7:0] read_word_1 = read_step_next[10:3];
  wire read_request = read_valid && !stall;
  wire read_even = read_request && (!read_word_0[0] || (read_pair && !read_word_1[0]));
  wire read_odd = read_request && (read_word_0[0] || (read_pair && read_word_1[0]));
  wire [HALF_AW-1:0] read_even_address = read_word_0[0] ? read_word_1[7:1] : read_word_0[7:1];
  wire [HALF_AW-1:0] read_odd_address = read_word_0[0] ? read_word_0[7:1] : read_word_1[7:1];

  reg [LANES-1:0] read_odd_s1;
  reg [2:0] read_position_s1[0:LANES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_odd_s1 <= {LANES{1'b0}};
      read_position_s1[0] <= 3'd0;
      read_position_s1[1] <= 3'd0;
    end else if (!stall) begin
      read_odd_s1 <= {read_word_1[0], read_word_0[0]};
      read_position_s1[0] <= read_step[2:0];
      read_position_s1[1] <= read_step_next[2:0];
    end
  end

  // banks
  genvar bank;
  genvar slot;
  genvar half;
  genvar lane;
  generate
    for (bank = 0; bank < TF_MAP_UNITS; bank = bank + 1) begin : g_bank
      wire bank_write = load_valid && (load_bank == bank);
      wire [WORD_WIDTH-1:0] bank_read_data[0:1][0:1];

      for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
        for (half = 0; half < 2; half = half + 1) begin : g_half
          wire half_write = bank_write && (load_slot == slot) && (load_word[0] == half);
          wire half_read = ((half == 0) ? read_even : read_odd) && (read_slot == slot);
          wire [HALF_AW-1:0] half_read_address = (half == 0) ? read_even_address : read_odd_address;

          // A slot is either loaded or decoded, so the load write and the
          // decode read of one RAM never meet.
          tf_ram_1rw #(
              .WIDTH     (WORD_WIDTH),
              .DEPTH     (HALF_WORDS),
              .ADDR_WIDTH(HALF_AW)
          ) u_half (
              .clk         (clk),
              .rst_n       (rst_n),
              .enable      (half_write || half_read),
              .write_enable(half_write),
              .address     (half_write ? load_word[7:1] : half_read_address),
              .write_data  (load_data),
              .read_data   (bank_read_data[slot][half])
          );
        end
      end

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        wire [WORD_WIDTH-1:0] lane_word = bank_read_data[read_slot][read_odd_s1[lane]];
        wire [ENTRY_WIDTH-1:0] lane_entry = lane_word[ENTRY_WIDTH*read_position_s1[lane]+:ENTRY_WIDTH];

        always @(posedge clk) begin
          if (!stall) begin
            slot_ls_s2[8*(LANES*bank+lane)+:8] <= lane_entry[7:0];
            slot_lp_s2[8*(LANES*bank+lane)+:8] <= read_decoder ? lane_entry[23:16] : lane_entry[15:8];
          end
        end
      end
    end
  endgenerate

  // tails
  reg [95:0] slot_tail[0:1];

  always @(posedge clk) begin
    if (load_tail_valid) begin
      slot_tail[load_slot] <= load_tail_data;
    end
  end

  assign slot_tail_0 = slot_tail[0];
  assign slot_tail_1 = slot_tail[1];

endmodule
