// One bank of the two table sets, with the pi words, the pi^-1 entries and the
// record of pi^-1 writes that finds repeats. Both tables are split by step
// parity, so a read gets steps t and t + 1 in one cycle. The pi entries of a
// group arrive in step order, so the bank assembles them into words of eight
// and writes the even and the odd slots of a word when it is full. The bank
// index never enters this module, so the eight banks are one design to
// synthesis.
module tf_ilv_table (
    input clk,
    input rst_n,

    // load of a set
    input        load_start,
    input        load_writing,
    input        load_set,
    input [10:0] load_last_step,

    // entries of this bank
    input  [  7:0] entry_hit,
    input  [ 87:0] entry_step,
    input  [111:0] entry_position,
    output         pi_pending,

    // pi^-1 writes from the network
    input         inverse_valid,
    input  [10:0] inverse_address,
    input  [13:0] inverse_position,
    output        inverse_repeat,

    // reads of the running half-iteration
    input         table_read_enable,
    input         table_read_pair,
    input         table_read_set,
    input         table_read_inverse,
    input  [10:0] table_read_step,
    input         table_read_set_q,
    input         table_read_inverse_q,
    input         table_read_swap_q,
    input  [ 1:0] table_read_even_slot_q,
    input  [ 1:0] table_read_odd_slot_q,
    output [27:0] table_read_position
);

  `include "tf_defs.vh"

  localparam ADDR_WIDTH = TF_SUBBLOCK_ADDR_WIDTH;
  localparam POSITION_WIDTH = TF_POSITION_WIDTH;
  localparam GROUP = 8;
  localparam SLOT_WIDTH = 3;
  localparam SLOTS = 1 << SLOT_WIDTH;
  localparam WORD_BITS = SLOTS * POSITION_WIDTH;
  localparam WORD_ADDR_WIDTH = ADDR_WIDTH - SLOT_WIDTH;
  localparam WORDS = (TF_SUBBLOCK_MAX + SLOTS - 1) / SLOTS;
  localparam HALF_SLOTS = SLOTS / 2;
  localparam HALF_WORD_BITS = HALF_SLOTS * POSITION_WIDTH;
  localparam HALF_DEPTH = (TF_SUBBLOCK_MAX + 1) / 2;
  localparam HALF_ADDR_WIDTH = ADDR_WIDTH - 1;
  localparam SETS = 2;

  // pi words
  reg     [      WORD_BITS-1:0] assembly_data;
  reg     [WORD_ADDR_WIDTH-1:0] assembly_word;
  reg                           assembly_pending;
  reg     [WORD_ADDR_WIDTH-1:0] first_word;
  reg     [      WORD_BITS-1:0] first_data;
  reg                           first_found;
  reg                           first_complete;
  reg     [WORD_ADDR_WIDTH-1:0] second_word;
  reg     [      WORD_BITS-1:0] second_data;
  reg                           second_complete;
  wire                          word_write;
  wire    [WORD_ADDR_WIDTH-1:0] word_address;
  wire    [      WORD_BITS-1:0] word_data;
  integer                       lane;

  always @(*) begin
    first_word      = assembly_word;
    first_data      = assembly_data;
    first_found     = 1'b0;
    first_complete  = 1'b0;
    second_word     = assembly_word;
    second_data     = assembly_data;
    second_complete = 1'b0;
    for (lane = 0; lane < GROUP; lane = lane + 1) begin
      if (entry_hit[lane] && !first_found) begin
        first_found = 1'b1;
        first_word  = entry_step[lane*ADDR_WIDTH+SLOT_WIDTH+:WORD_ADDR_WIDTH];
      end
    end
    for (lane = 0; lane < GROUP; lane = lane + 1) begin
      if (entry_hit[lane]) begin
        if (entry_step[lane*ADDR_WIDTH+SLOT_WIDTH+:WORD_ADDR_WIDTH] == first_word) begin
          first_data[entry_step[lane*ADDR_WIDTH+:SLOT_WIDTH]*POSITION_WIDTH+:POSITION_WIDTH] =
              entry_position[lane*POSITION_WIDTH+:POSITION_WIDTH];
          if (entry_step[lane*ADDR_WIDTH+:SLOT_WIDTH] == {SLOT_WIDTH{1'b1}} ||
              entry_step[lane*ADDR_WIDTH+:ADDR_WIDTH] == load_last_step) begin
            first_complete = 1'b1;
          end
        end else begin
          second_word = entry_step[lane*ADDR_WIDTH+SLOT_WIDTH+:WORD_ADDR_WIDTH];
          second_data[entry_step[lane*ADDR_WIDTH+:SLOT_WIDTH]*POSITION_WIDTH+:POSITION_WIDTH] =
              entry_position[lane*POSITION_WIDTH+:POSITION_WIDTH];
          if (entry_step[lane*ADDR_WIDTH+:ADDR_WIDTH] == load_last_step) begin
            second_complete = 1'b1;
          end
        end
      end
    end
  end

  // A group can finish two words of one bank only when the second ends
  // the sub-block. That word waits a cycle, which is always free because
  // the following entries belong to later banks.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assembly_pending <= 1'b0;
    end else if (load_start) begin
      assembly_pending <= 1'b0;
    end else if (assembly_pending) begin
      assembly_pending <= 1'b0;
    end else if (first_found && first_complete) begin
      assembly_pending <= second_complete;
    end
  end

  always @(posedge clk) begin
    if (!assembly_pending && first_found) begin
      if (first_complete) begin
        assembly_word <= second_word;
        assembly_data <= second_data;
      end else begin
        assembly_word <= first_word;
        assembly_data <= first_data;
      end
    end
  end

  assign pi_pending = assembly_pending;
  assign word_write = assembly_pending || (first_found && first_complete);
  assign word_address = assembly_pending ? assembly_word : first_word;
  assign word_data = assembly_pending ? assembly_data : first_data;

  // We keep the record of pi^-1 writes in flops rather than a RAM because it
  // is cleared in one cycle when a load starts.
  reg [TF_SUBBLOCK_MAX-1:0] written;

  assign inverse_repeat = inverse_valid && written[inverse_address];

  always @(posedge clk) begin
    if (load_start) begin
      written <= {TF_SUBBLOCK_MAX{1'b0}};
    end else if (inverse_valid) begin
      written[inverse_address] <= 1'b1;
    end
  end

  // even and odd slots of a word
  reg [HALF_WORD_BITS-1:0] word_even;
  reg [HALF_WORD_BITS-1:0] word_odd;
  integer slot;

  always @(*) begin
    for (slot = 0; slot < HALF_SLOTS; slot = slot + 1) begin
      word_even[slot*POSITION_WIDTH+:POSITION_WIDTH] = word_data[2*slot*POSITION_WIDTH+:POSITION_WIDTH];
      word_odd[slot*POSITION_WIDTH+:POSITION_WIDTH] =
          word_data[(2*slot+1)*POSITION_WIDTH+:POSITION_WIDTH];
    end
  end

  // Steps t and t + 1 sit at index (t + 1) / 2 of the even tables and t / 2
  // of the odd ones, whatever the parity of t.
  wire [HALF_ADDR_WIDTH-1:0] read_even_index = table_read_step[ADDR_WIDTH-1:1] +
      {{(HALF_ADDR_WIDTH - 1) {1'b0}}, table_read_step[0]};
  wire [HALF_ADDR_WIDTH-1:0] read_odd_index = table_read_step[ADDR_WIDTH-1:1];
  wire read_even = table_read_enable && (!table_read_step[0] || table_read_pair);
  wire read_odd = table_read_enable && (table_read_step[0] || table_read_pair);
  wire inverse_even = inverse_valid && !inverse_address[0];
  wire inverse_odd = inverse_valid && inverse_address[0];

  // table sets
  wire [HALF_WORD_BITS-1:0] pi_even_data[0:SETS-1];
  wire [HALF_WORD_BITS-1:0] pi_odd_data[0:SETS-1];
  wire [POSITION_WIDTH-1:0] inverse_even_data[0:SETS-1];
  wire [POSITION_WIDTH-1:0] inverse_odd_data[0:SETS-1];
  wire [HALF_WORD_BITS-1:0] pi_even_word;
  wire [HALF_WORD_BITS-1:0] pi_odd_word;
  wire [POSITION_WIDTH-1:0] even_position;
  wire [POSITION_WIDTH-1:0] odd_position;

  genvar table_set;
  generate
    for (table_set = 0; table_set < SETS; table_set = table_set + 1) begin : g_set
      wire loading = load_writing && (load_set == table_set);
      wire pi_write = loading && word_write;
      wire inverse_even_write = loading && inverse_even;
      wire inverse_odd_write = loading && inverse_odd;
      wire set_read = (table_read_set == table_set);
      wire pi_even_read = read_even && set_read && !table_read_inverse;
      wire pi_odd_read = read_odd && set_read && !table_read_inverse;
      wire inverse_even_read = read_even && set_read && table_read_inverse;
      wire inverse_odd_read = read_odd && set_read && table_read_inverse;

      tf_ram_1rw #(
          .WIDTH     (HALF_WORD_BITS),
          .DEPTH     (WORDS),
          .ADDR_WIDTH(WORD_ADDR_WIDTH)
      ) u_pi_even_ram (
          .clk         (clk),
          .rst_n       (rst_n),
          .enable      (pi_write || pi_even_read),
          .write_enable(pi_write),
          .address     (pi_write ? word_address : read_even_index[HALF_ADDR_WIDTH-1:2]),
          .write_data  (word_even),
          .read_data   (pi_even_data[table_set])
      );

      tf_ram_1rw #(
          .WIDTH     (HALF_WORD_BITS),
          .DEPTH     (WORDS),
          .ADDR_WIDTH(WORD_ADDR_WIDTH)
      ) u_pi_odd_ram (
          .clk         (clk),
          .rst_n       (rst_n),
          .enable      (pi_write || pi_odd_read),
          .write_enable(pi_write),
          .address     (pi_write ? word_address : read_odd_index[HALF_ADDR_WIDTH-1:2]),
          .write_data  (word_odd),
          .read_data   (pi_odd_data[table_set])
      );

      tf_ram_1rw #(
          .WIDTH     (POSITION_WIDTH),
          .DEPTH     (HALF_DEPTH),
          .ADDR_WIDTH(HALF_ADDR_WIDTH)
      ) u_inverse_even_ram (
          .clk         (clk),
          .rst_n       (rst_n),
          .enable      (inverse_even_write || inverse_even_read),
          .write_enable(inverse_even_write),
          .address     (inverse_even_write ? inverse_address[ADDR_WIDTH-1:1] : read_even_index),
          .write_data  (inverse_position),
          .read_data   (inverse_even_data[table_set])
      );

      tf_ram_1rw #(
          .WIDTH     (POSITION_WIDTH),
          .DEPTH     (HALF_DEPTH),
          .ADDR_WIDTH(HALF_ADDR_WIDTH)
      ) u_inverse_odd_ram (
          .clk         (clk),
          .rst_n       (rst_n),
          .enable      (inverse_odd_write || inverse_odd_read),
          .write_enable(inverse_odd_write),
          .address     (inverse_odd_write ? inverse_address[ADDR_WIDTH-1:1] : read_odd_index),
          .write_data  (inverse_position),
          .read_data   (inverse_odd_data[table_set])
      );
    end
  endgenerate

  // lane 0 is step t
  assign pi_even_word = pi_even_data[table_read_set_q];
  assign pi_odd_word = pi_odd_data[table_read_set_q];
  assign even_position = table_read_inverse_q ? inverse_even_data[table_read_set_q] :
      pi_even_word[table_read_even_slot_q*POSITION_WIDTH+:POSITION_WIDTH];
  assign odd_position = table_read_inverse_q ? inverse_odd_data[table_read_set_q] :
      pi_odd_word[table_read_odd_slot_q*POSITION_WIDTH+:POSITION_WIDTH];
  assign table_read_position = table_read_swap_q ? {even_position, odd_position} :
      {odd_position, even_position};

endmodule
