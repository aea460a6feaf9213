// Drain of a filled soft buffer into an engine slot. Each cycle reads eight
// natural positions of the three streams for one load word (word w of bank j
// holds steps 8w to 8w + 7 of sub-block j), then the four tail entries. The
// filler rule is applied here, on the engine side only. Words wait in a
// small FIFO for load_ready, and a word is started only when the FIFO has
// room for everything in flight.
module tf_rr_drain (
    input clk,
    input rst_n,

    // job
    input         start,
    input         stop,
    input  [10:0] subblock_length,
    input  [ 4:0] dummies,
    input  [13:0] filler,
    input  [ 1:0] engine,
    input         slot,
    output        drain_busy,

    // soft buffer
    output reg [ 48-1:0] buf_read_enable,
    output reg [480-1:0] buf_read_address,
    input      [384-1:0] buf_read_data,
    input      [    7:0] buf_special_data,

    // engine load ports
    output [  3:0] load_valid,
    input  [  3:0] load_ready,
    output         load_slot,
    output [  2:0] load_bank,
    output [  7:0] load_word,
    output [191:0] load_data,
    output [  3:0] load_tail_valid,
    output [ 95:0] load_tail_data
);

  localparam LANES = 24;
  localparam BANKS = 48;
  localparam FIFO_DEPTH = 4;
  localparam ENTRY_WIDTH = 1 + 3 + 8 + 192;

  // word sequence
  reg         seq_run;
  reg         seq_tail;
  reg  [ 2:0] seq_bank;
  reg  [ 7:0] seq_word;
  reg  [10:0] seq_step;
  reg  [13:0] seq_entry;
  reg  [13:0] seq_bank_entry;

  reg         d1_valid;
  reg         d2_valid;
  wire [ 2:0] fifo_count;
  wire        seq_room = ({1'b0, fifo_count} + {3'd0, d1_valid} + {3'd0, d2_valid}) < FIFO_DEPTH;
  wire        seq_issue = seq_run && !stop && seq_room;
  wire [10:0] seq_step_next = seq_step + 11'd8;
  wire        seq_bank_end = (seq_step_next >= subblock_length);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_run        <= 1'b0;
      seq_tail       <= 1'b0;
      seq_bank       <= 3'd0;
      seq_word       <= 8'd0;
      seq_step       <= 11'd0;
      seq_entry      <= 14'd0;
      seq_bank_entry <= 14'd0;
    end else if (stop) begin
      seq_run <= 1'b0;
    end else if (start) begin
      seq_run        <= 1'b1;
      seq_tail       <= 1'b0;
      seq_bank       <= 3'd0;
      seq_word       <= 8'd0;
      seq_step       <= 11'd0;
      seq_entry      <= 14'd0;
      seq_bank_entry <= 14'd0;
    end else if (seq_issue) begin
      if (seq_tail) begin
        seq_run <= 1'b0;
      end else if (seq_bank_end) begin
        seq_word       <= 8'd0;
        seq_step       <= 11'd0;
        seq_bank       <= seq_bank + 3'd1;
        seq_entry      <= seq_bank_entry + {3'd0, subblock_length};
        seq_bank_entry <= seq_bank_entry + {3'd0, subblock_length};
        seq_tail       <= (seq_bank == 3'd7);
      end else begin
        seq_word  <= seq_word + 8'd1;
        seq_step  <= seq_step_next;
        seq_entry <= seq_entry + 14'd8;
      end
    end
  end

  // lanes of the word
  reg     [   LANES-1:0] lane_valid;
  reg     [ 2*LANES-1:0] lane_sub;
  reg     [14*LANES-1:0] lane_x;
  reg     [   LANES-1:0] lane_special;
  reg     [   LANES-1:0] lane_filler;
  reg     [        13:0] lane_y;
  integer                lane;
  integer                step;
  integer                sub;

  always @(*) begin
    lane_y = 14'd0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      step = lane / 3;
      sub = lane % 3;
      lane_y = {9'd0, dummies} + seq_entry + step[13:0];
      lane_valid[lane] = seq_tail ? (step < 4) : ({3'd0, seq_step} + step[13:0] <
                                                  {3'd0, subblock_length});
      lane_sub[2*lane+:2] = sub[1:0];
      lane_x[14*lane+:14] = (sub == 2) ? lane_y - 14'd1 : lane_y;
      lane_special[lane] = (sub == 2) && (lane_y == 14'd0);
      lane_filler[lane] = (sub != 2) && (seq_entry + step[13:0] < filler);
    end
  end

  // d1: bank read
  reg                d1_tail;
  reg [         2:0] d1_bank;
  reg [         7:0] d1_word;
  reg [   LANES-1:0] d1_lane_valid;
  reg [ 2*LANES-1:0] d1_lane_sub;
  reg [14*LANES-1:0] d1_lane_x;
  reg [   LANES-1:0] d1_lane_special;
  reg [   LANES-1:0] d1_lane_filler;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid      <= 1'b0;
      d1_lane_valid <= {LANES{1'b0}};
    end else begin
      d1_valid <= seq_issue;
      if (seq_issue) begin
        d1_lane_valid <= lane_valid;
      end
    end
  end

  always @(posedge clk) begin
    if (seq_issue) begin
      d1_tail         <= seq_tail;
      d1_bank         <= seq_bank;
      d1_word         <= seq_word;
      d1_lane_sub     <= lane_sub;
      d1_lane_x       <= lane_x;
      d1_lane_special <= lane_special;
      d1_lane_filler  <= lane_filler;
    end
  end

  wire [ 4*LANES-1:0] d1_lane_bank;
  wire [   BANKS-1:0] d1_bank_enable;
  wire [10*BANKS-1:0] d1_bank_address;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 5*BANKS-1:0] d1_bank_lane;
  /* verilator lint_on UNUSEDSIGNAL */

  tf_rr_route u_route (
      .lane_valid  (d1_lane_valid & ~d1_lane_special),
      .lane_sub    (d1_lane_sub),
      .lane_x      (d1_lane_x),
      .lane_bank   (d1_lane_bank),
      .bank_enable (d1_bank_enable),
      .bank_address(d1_bank_address),
      .bank_lane   (d1_bank_lane)
  );

  always @(*) begin
    buf_read_enable  = d1_valid ? d1_bank_enable : {BANKS{1'b0}};
    buf_read_address = d1_bank_address;
  end

  // d2: word assembly
  reg               d2_tail;
  reg [        2:0] d2_bank;
  reg [        7:0] d2_word;
  reg [  LANES-1:0] d2_lane_valid;
  reg [2*LANES-1:0] d2_lane_sub;
  reg [4*LANES-1:0] d2_lane_bank;
  reg [  LANES-1:0] d2_lane_special;
  reg [  LANES-1:0] d2_lane_filler;
  reg [8*LANES-1:0] d2_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d2_valid <= 1'b0;
    end else begin
      d2_valid <= d1_valid;
    end
  end

  always @(posedge clk) begin
    if (d1_valid) begin
      d2_tail         <= d1_tail;
      d2_bank         <= d1_bank;
      d2_word         <= d1_word;
      d2_lane_valid   <= d1_lane_valid;
      d2_lane_sub     <= d1_lane_sub;
      d2_lane_bank    <= d1_lane_bank;
      d2_lane_special <= d1_lane_special;
      d2_lane_filler  <= d1_lane_filler;
    end
  end

  integer data_lane;
  always @(*) begin
    for (data_lane = 0; data_lane < LANES; data_lane = data_lane + 1) begin
      if (!d2_lane_valid[data_lane]) begin
        d2_data[8*data_lane+:8] = 8'd0;
      end else if (d2_lane_filler[data_lane]) begin
        d2_data[8*data_lane+:8] = 8'd127;
      end else if (d2_lane_special[data_lane]) begin
        d2_data[8*data_lane+:8] = buf_special_data;
      end else begin
        d2_data[8*data_lane+:8] =
            buf_read_data[8*{d2_lane_sub[2*data_lane+:2], d2_lane_bank[4*data_lane+:4]}+:8];
      end
    end
  end

  // words to the engine
  wire                   fifo_valid;
  wire                   fifo_ready;
  wire [ENTRY_WIDTH-1:0] fifo_head;
  wire                   fifo_tail = fifo_head[ENTRY_WIDTH-1];
  reg  [            1:0] drain_engine;
  reg                    drain_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_engine <= 2'd0;
      drain_slot   <= 1'b0;
    end else if (start) begin
      drain_engine <= engine;
      drain_slot   <= slot;
    end
  end

  tf_fifo #(
      .WIDTH(ENTRY_WIDTH),
      .DEPTH(FIFO_DEPTH)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (d2_valid),
      .in_ready (fifo_in_ready),
      .in_data  ({d2_tail, d2_bank, d2_word, d2_data}),
      .out_valid(fifo_valid),
      .out_ready(fifo_ready),
      .out_data (fifo_head),
      .count    (fifo_count)
  );

  wire [3:0] drain_select = 4'd1 << drain_engine;

  assign fifo_ready      = fifo_valid && (fifo_tail || load_ready[drain_engine]);
  assign load_valid      = (fifo_valid && !fifo_tail) ? drain_select : 4'd0;
  assign load_tail_valid = (fifo_valid && fifo_tail) ? drain_select : 4'd0;
  assign load_slot       = drain_slot;
  assign load_bank       = fifo_head[ENTRY_WIDTH-2-:3];
  assign load_word       = fifo_head[ENTRY_WIDTH-5-:8];
  assign load_data       = fifo_head[191:0];
  assign load_tail_data  = fifo_head[95:0];
  assign drain_busy      = seq_run || d1_valid || d2_valid || fifo_valid;

endmodule
