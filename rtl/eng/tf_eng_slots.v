// Two input slots of the engine. A slot has eight banks with one 192-bit word
// per eight steps of a sub-block, and its tail entries are kept in registers.
// The common MAP request reads the decoding slot. Each segment keeps the last
// word it read, so a bank is read only when a segment moves to a new word,
// and never more than once per cycle.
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
    input             stall,
    input             read_slot,
    input             read_decoder,
    input             read_restart,
    input             read_valid,
    input             read_segment,
    input      [10:0] read_step,
    output reg [63:0] slot_ls_s2,
    output reg [63:0] slot_lp_s2
);

  `include "tf_defs.vh"

  localparam BANK_WORDS = (TF_SUBBLOCK_MAX + 7) / 8;
  localparam WORD_WIDTH = 192;
  localparam ENTRY_WIDTH = 24;

  // request stage
  reg [7:0] slot_last_word[0:1];
  reg [1:0] slot_last_known;
  wire [7:0] slot_request_word = read_step[10:3];
  wire slot_request = read_valid && !stall;
  wire        slot_fresh = !slot_last_known[read_segment] ||
      (slot_last_word[read_segment] != slot_request_word);
  wire slot_read = slot_request && slot_fresh;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_last_known   <= 2'b00;
      slot_last_word[0] <= 8'd0;
      slot_last_word[1] <= 8'd0;
    end else if (read_restart) begin
      slot_last_known <= 2'b00;
    end else if (slot_request) begin
      slot_last_known[read_segment] <= 1'b1;
      slot_last_word[read_segment]  <= slot_request_word;
    end
  end

  reg       slot_valid_s1;
  reg       slot_fresh_s1;
  reg       slot_segment_s1;
  reg [2:0] slot_position_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_s1    <= 1'b0;
      slot_fresh_s1    <= 1'b0;
      slot_segment_s1  <= 1'b0;
      slot_position_s1 <= 3'd0;
    end else if (!stall) begin
      slot_valid_s1    <= read_valid;
      slot_fresh_s1    <= slot_fresh;
      slot_segment_s1  <= read_segment;
      slot_position_s1 <= read_step[2:0];
    end
  end

  // banks
  genvar bank;
  generate
    for (bank = 0; bank < TF_MAP_UNITS; bank = bank + 1) begin : g_bank
      wire [ WORD_WIDTH-1:0] bank_read_data_0;
      wire [ WORD_WIDTH-1:0] bank_read_data_1;
      wire                   bank_write = load_valid && (load_bank == bank);
      reg  [ WORD_WIDTH-1:0] bank_word_held                                 [0:1];
      wire [ WORD_WIDTH-1:0] bank_read_data;
      wire [ WORD_WIDTH-1:0] bank_word;
      wire [ENTRY_WIDTH-1:0] bank_entry;

      // A slot is either loaded or decoded, so the load write and the
      // decode read of one RAM never meet.
      tf_ram_1rw #(
          .WIDTH     (WORD_WIDTH),
          .DEPTH     (BANK_WORDS),
          .ADDR_WIDTH(8)
      ) u_slot_0 (
          .clk         (clk),
          .rst_n       (rst_n),
          .enable      ((bank_write && !load_slot) || (slot_read && !read_slot)),
          .write_enable(bank_write && !load_slot),
          .address     ((bank_write && !load_slot) ? load_word : slot_request_word),
          .write_data  (load_data),
          .read_data   (bank_read_data_0)
      );

      tf_ram_1rw #(
          .WIDTH     (WORD_WIDTH),
          .DEPTH     (BANK_WORDS),
          .ADDR_WIDTH(8)
      ) u_slot_1 (
          .clk         (clk),
          .rst_n       (rst_n),
          .enable      ((bank_write && load_slot) || (slot_read && read_slot)),
          .write_enable(bank_write && load_slot),
          .address     ((bank_write && load_slot) ? load_word : slot_request_word),
          .write_data  (load_data),
          .read_data   (bank_read_data_1)
      );

      assign bank_read_data = read_slot ? bank_read_data_1 : bank_read_data_0;
      assign bank_word = slot_fresh_s1 ? bank_read_data : bank_word_held[slot_segment_s1];
      assign bank_entry = bank_word[ENTRY_WIDTH*slot_position_s1+:ENTRY_WIDTH];

      always @(posedge clk) begin
        if (!stall && slot_valid_s1 && slot_fresh_s1) begin
          bank_word_held[slot_segment_s1] <= bank_read_data;
        end
      end

      always @(posedge clk) begin
        if (!stall) begin
          slot_ls_s2[8*bank+:8] <= bank_entry[7:0];
          slot_lp_s2[8*bank+:8] <= read_decoder ? bank_entry[23:16] : bank_entry[15:8];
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
