// Read buffer of one client. Space is reserved when a burst is granted and
// R beats are written in arrival order, which is request order because the
// client has an ID of its own. The answer side walks the checked requests in
// order, reading the RAM straight onto the client port, and answers a refused
// request with one REGION beat once everything before it has gone out.
module tf_dma_rbuf #(
    parameter DEPTH = 32,
    parameter ADDR_WIDTH = $clog2(DEPTH),
    parameter COUNT_WIDTH = $clog2(DEPTH + 1),
    parameter ORDER_DEPTH = 4,
    parameter ORDER_COUNT_WIDTH = $clog2(ORDER_DEPTH + 1)
) (
    input clk,
    input rst_n,

    // checked requests, in client order
    input                          order_push,
    input                          order_refused,
    input  [                 11:0] order_beats,
    input  [                  2:0] order_queue,
    output [ORDER_COUNT_WIDTH-1:0] order_count,

    // space
    input                        reserve,
    input      [            4:0] reserve_length,
    output reg [COUNT_WIDTH-1:0] buffer_free,

    // R beats of this client
    input         beat_write,
    input [255:0] beat_data,
    input         beat_error,

    // client read data
    output reg         rd_valid,
    input              rd_ready,
    output     [255:0] rd_data,
    output reg         rd_last,
    output     [  1:0] rd_status,
    output reg [  2:0] rd_queue
);

  `include "tf_defs.vh"

  // unused FIFO outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  localparam ORDER_WIDTH = 1 + TF_DMA_LEN_WIDTH + TF_QUEUE_WIDTH;
  localparam RAM_WIDTH = TF_AXI_DATA_WIDTH + 1;
  localparam integer ENTRIES = DEPTH;
  localparam [COUNT_WIDTH-1:0] FULL = ENTRIES[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] COUNT_ONE = 1;
  localparam [ADDR_WIDTH-1:0] ADDR_ONE = 1;

  // request order
  wire                        rbuf_head_valid;
  wire                        rbuf_head_take;
  wire                        rbuf_head_refused;
  wire [TF_DMA_LEN_WIDTH-1:0] rbuf_head_last_beat;
  wire [  TF_QUEUE_WIDTH-1:0] rbuf_head_queue;

  tf_fifo #(
      .WIDTH(ORDER_WIDTH),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (order_push),
      .in_ready (),
      .in_data  ({order_refused, order_beats - 12'd1, order_queue}),
      .out_valid(rbuf_head_valid),
      .out_ready(rbuf_head_take),
      .out_data ({rbuf_head_refused, rbuf_head_last_beat, rbuf_head_queue}),
      .count    (order_count)
  );

  // buffer RAM
  reg  [ ADDR_WIDTH-1:0] rbuf_write_address;
  reg  [ ADDR_WIDTH-1:0] rbuf_read_address;
  reg  [COUNT_WIDTH-1:0] rbuf_filled;
  wire [  RAM_WIDTH-1:0] rbuf_read_data;
  wire                   rbuf_read;

  tf_ram_1r1w #(
      .WIDTH     (RAM_WIDTH),
      .DEPTH     (DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (beat_write),
      .write_address(rbuf_write_address),
      .write_data   ({beat_error, beat_data}),
      .read_enable  (rbuf_read),
      .read_address (rbuf_read_address),
      .read_data    (rbuf_read_data)
  );

  // answer side
  reg                         rbuf_refused;
  reg  [TF_DMA_LEN_WIDTH-1:0] rbuf_beat;
  wire                        rbuf_advance;
  wire                        rbuf_refuse;
  wire                        rbuf_head_last;

  assign rbuf_advance = !rd_valid || rd_ready;
  assign rbuf_refuse = rbuf_advance && rbuf_head_valid && rbuf_head_refused;
  assign rbuf_read = rbuf_advance && rbuf_head_valid && !rbuf_head_refused &&
      (rbuf_filled != {COUNT_WIDTH{1'b0}});
  assign rbuf_head_last = (rbuf_beat == rbuf_head_last_beat);
  assign rbuf_head_take = rbuf_refuse || (rbuf_read && rbuf_head_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid     <= 1'b0;
      rd_last      <= 1'b0;
      rbuf_refused <= 1'b0;
      rd_queue     <= {TF_QUEUE_WIDTH{1'b0}};
      rbuf_beat    <= {TF_DMA_LEN_WIDTH{1'b0}};
    end else if (rbuf_advance) begin
      rd_valid <= rbuf_refuse || rbuf_read;
      if (rbuf_refuse || rbuf_read) begin
        rd_last      <= rbuf_head_take;
        rbuf_refused <= rbuf_refuse;
        rd_queue     <= rbuf_head_queue;
      end
      if (rbuf_read) begin
        rbuf_beat <= rbuf_head_last ? {TF_DMA_LEN_WIDTH{1'b0}} : rbuf_beat + 12'd1;
      end
    end
  end

  assign rd_data = rbuf_refused ? {TF_AXI_DATA_WIDTH{1'b0}} : rbuf_read_data[TF_AXI_DATA_WIDTH-1:0];
  assign rd_status = rbuf_refused ? TF_DMA_STATUS_REGION :
      rbuf_read_data[TF_AXI_DATA_WIDTH] ? TF_DMA_STATUS_BUS : TF_DMA_STATUS_OK;

  // pointers and counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rbuf_write_address <= {ADDR_WIDTH{1'b0}};
      rbuf_read_address  <= {ADDR_WIDTH{1'b0}};
      rbuf_filled        <= {COUNT_WIDTH{1'b0}};
      buffer_free        <= FULL;
    end else begin
      if (beat_write) begin
        rbuf_write_address <= rbuf_write_address + ADDR_ONE;
      end
      if (rbuf_read) begin
        rbuf_read_address <= rbuf_read_address + ADDR_ONE;
      end
      rbuf_filled <= rbuf_filled + (beat_write ? COUNT_ONE : {COUNT_WIDTH{1'b0}}) -
          (rbuf_read ? COUNT_ONE : {COUNT_WIDTH{1'b0}});
      buffer_free <= buffer_free + (rbuf_read ? COUNT_ONE : {COUNT_WIDTH{1'b0}}) -
          (reserve ? {{(COUNT_WIDTH - 5) {1'b0}}, reserve_length} : {COUNT_WIDTH{1'b0}});
    end
  end

endmodule
