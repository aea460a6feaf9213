// Write buffer and answers of one client. Data beats are taken only once
// their request has been checked, and beats of a refused request are
// dropped. The others wait in the buffer until bursts claim them for AW. B
// responses come back in AW order, and every request is answered once, in
// request order, after the B of its last burst or after its dropped data.
module tf_dma_wbuf #(
    parameter DEPTH = 32,
    parameter ADDR_WIDTH = $clog2(DEPTH),
    parameter COUNT_WIDTH = $clog2(DEPTH + 1),
    parameter ORDER_DEPTH = 4,
    parameter ORDER_COUNT_WIDTH = $clog2(ORDER_DEPTH + 1),
    parameter BURST_DEPTH = 8
) (
    input clk,
    input rst_n,
    input dma_run,

    // checked requests, in client order
    input                          order_push,
    input                          order_refused,
    input  [                 11:0] order_beats,
    input  [                  2:0] order_queue,
    output [ORDER_COUNT_WIDTH-1:0] order_count,

    // client write data
    input          wr_valid,
    output         wr_ready,
    input  [255:0] wr_data,
    input  [ 31:0] wr_strb,

    // bursts
    output reg [COUNT_WIDTH-1:0] buffer_unclaimed,
    input                        claim,
    input      [            4:0] claim_length,
    input                        claim_last,

    // W data
    input          beat_read,
    output [287:0] beat_data,

    // B responses of this client
    input b_valid,
    input b_error,

    // client answers
    output reg       wr_resp_valid,
    input            wr_resp_ready,
    output reg [1:0] wr_resp_status,
    output reg [2:0] wr_resp_queue
);

  `include "tf_defs.vh"

  // unused FIFO outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  localparam ORDER_WIDTH = 1 + TF_DMA_LEN_WIDTH;
  localparam ANSWER_WIDTH = 1 + TF_QUEUE_WIDTH;
  localparam RAM_WIDTH = TF_AXI_DATA_WIDTH + TF_AXI_STRB_WIDTH;
  localparam integer ENTRIES = DEPTH;
  localparam [COUNT_WIDTH-1:0] FULL = ENTRIES[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] COUNT_ONE = 1;
  localparam [ADDR_WIDTH-1:0] ADDR_ONE = 1;
  localparam [ORDER_COUNT_WIDTH-1:0] ORDER_ONE = 1;

  // request order on the data side
  wire                        wbuf_data_head_valid;
  wire                        wbuf_data_head_refused;
  wire [TF_DMA_LEN_WIDTH-1:0] wbuf_data_head_last_beat;
  wire                        wbuf_data_head_take;

  tf_fifo #(
      .WIDTH(ORDER_WIDTH),
      .DEPTH(ORDER_DEPTH)
  ) u_data_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (order_push),
      .in_ready (),
      .in_data  ({order_refused, order_beats - 12'd1}),
      .out_valid(wbuf_data_head_valid),
      .out_ready(wbuf_data_head_take),
      .out_data ({wbuf_data_head_refused, wbuf_data_head_last_beat}),
      .count    ()
  );

  // data intake
  reg  [       ADDR_WIDTH-1:0] wbuf_write_address;
  reg  [       ADDR_WIDTH-1:0] wbuf_read_address;
  reg  [      COUNT_WIDTH-1:0] wbuf_held;
  reg  [ TF_DMA_LEN_WIDTH-1:0] wbuf_beat;
  reg  [ORDER_COUNT_WIDTH-1:0] wbuf_dropped;
  wire                         wbuf_take_beat;
  wire                         wbuf_store;
  wire                         wbuf_drop_done;
  wire                         wbuf_answer_drop;

  assign wr_ready = dma_run && wbuf_data_head_valid && (wbuf_data_head_refused || (wbuf_held != FULL));
  assign wbuf_take_beat = wr_valid && wr_ready;
  assign wbuf_store = wbuf_take_beat && !wbuf_data_head_refused;
  assign wbuf_data_head_take = wbuf_take_beat && (wbuf_beat == wbuf_data_head_last_beat);
  assign wbuf_drop_done = wbuf_data_head_take && wbuf_data_head_refused;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_beat <= {TF_DMA_LEN_WIDTH{1'b0}};
    end else if (wbuf_take_beat) begin
      wbuf_beat <= wbuf_data_head_take ? {TF_DMA_LEN_WIDTH{1'b0}} : wbuf_beat + 12'd1;
    end
  end

  tf_ram_1r1w #(
      .WIDTH     (RAM_WIDTH),
      .DEPTH     (DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (wbuf_store),
      .write_address(wbuf_write_address),
      .write_data   ({wr_strb, wr_data}),
      .read_enable  (beat_read),
      .read_address (wbuf_read_address),
      .read_data    (beat_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_write_address <= {ADDR_WIDTH{1'b0}};
      wbuf_read_address  <= {ADDR_WIDTH{1'b0}};
      wbuf_held          <= {COUNT_WIDTH{1'b0}};
      buffer_unclaimed   <= {COUNT_WIDTH{1'b0}};
    end else begin
      if (wbuf_store) begin
        wbuf_write_address <= wbuf_write_address + ADDR_ONE;
      end
      if (beat_read) begin
        wbuf_read_address <= wbuf_read_address + ADDR_ONE;
      end
      wbuf_held <= wbuf_held + (wbuf_store ? COUNT_ONE : {COUNT_WIDTH{1'b0}}) -
          (beat_read ? COUNT_ONE : {COUNT_WIDTH{1'b0}});
      buffer_unclaimed <= buffer_unclaimed + (wbuf_store ? COUNT_ONE : {COUNT_WIDTH{1'b0}}) -
          (claim ? {{(COUNT_WIDTH - 5) {1'b0}}, claim_length} : {COUNT_WIDTH{1'b0}});
    end
  end

  // bursts awaiting B
  wire wbuf_burst_last;
  reg  wbuf_error;
  wire wbuf_request_done;
  wire wbuf_done_valid;
  wire wbuf_done_error;
  wire wbuf_done_take;

  tf_fifo #(
      .WIDTH(1),
      .DEPTH(BURST_DEPTH)
  ) u_burst (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (claim),
      .in_ready (),
      .in_data  (claim_last),
      .out_valid(),
      .out_ready(b_valid),
      .out_data (wbuf_burst_last),
      .count    ()
  );

  assign wbuf_request_done = b_valid && wbuf_burst_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_error <= 1'b0;
    end else if (b_valid) begin
      wbuf_error <= wbuf_burst_last ? 1'b0 : (wbuf_error || b_error);
    end
  end

  // written requests awaiting their answer, one per order entry at most
  tf_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER_DEPTH)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (wbuf_request_done),
      .in_ready (),
      .in_data  (wbuf_error || b_error),
      .out_valid(wbuf_done_valid),
      .out_ready(wbuf_done_take),
      .out_data (wbuf_done_error),
      .count    ()
  );

  // answers
  wire                      wbuf_answer_head_valid;
  wire                      wbuf_answer_head_refused;
  wire [TF_QUEUE_WIDTH-1:0] wbuf_answer_head_queue;
  wire                      wbuf_answer_take;
  wire                      wbuf_answer_advance;

  tf_fifo #(
      .WIDTH(ANSWER_WIDTH),
      .DEPTH(ORDER_DEPTH)
  ) u_answer_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (order_push),
      .in_ready (),
      .in_data  ({order_refused, order_queue}),
      .out_valid(wbuf_answer_head_valid),
      .out_ready(wbuf_answer_take),
      .out_data ({wbuf_answer_head_refused, wbuf_answer_head_queue}),
      .count    (order_count)
  );

  assign wbuf_answer_advance = !wr_resp_valid || wr_resp_ready;
  assign wbuf_answer_drop = wbuf_answer_advance && wbuf_answer_head_valid && wbuf_answer_head_refused &&
      (wbuf_dropped != {ORDER_COUNT_WIDTH{1'b0}});
  assign wbuf_done_take = wbuf_answer_advance && wbuf_answer_head_valid && !wbuf_answer_head_refused &&
      wbuf_done_valid;
  assign wbuf_answer_take = wbuf_answer_drop || wbuf_done_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_dropped <= {ORDER_COUNT_WIDTH{1'b0}};
    end else begin
      wbuf_dropped <= wbuf_dropped + (wbuf_drop_done ? ORDER_ONE : {ORDER_COUNT_WIDTH{1'b0}}) -
          (wbuf_answer_drop ? ORDER_ONE : {ORDER_COUNT_WIDTH{1'b0}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_resp_valid  <= 1'b0;
      wr_resp_status <= TF_DMA_STATUS_OK;
      wr_resp_queue  <= {TF_QUEUE_WIDTH{1'b0}};
    end else if (wbuf_answer_advance) begin
      wr_resp_valid <= wbuf_answer_take;
      if (wbuf_answer_take) begin
        wr_resp_status <= wbuf_answer_drop ? TF_DMA_STATUS_REGION :
            wbuf_done_error ? TF_DMA_STATUS_BUS : TF_DMA_STATUS_OK;
        wr_resp_queue <= wbuf_answer_head_queue;
      end
    end
  end

endmodule
