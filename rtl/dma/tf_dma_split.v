// Splits one client's checked requests into INCR bursts of at most 16 beats
// that stop at every 4 KB boundary. The next burst is worked out while the
// current one waits for its grant, so a client can be granted every cycle.
module tf_dma_split (
    input clk,
    input rst_n,

    input         request_valid,
    output        request_take,
    input  [ 2:0] request_queue,
    input  [34:0] request_addr,
    input  [11:0] request_beats,

    output reg        burst_valid,
    output reg [34:0] burst_addr,
    output reg [ 4:0] burst_length,
    output reg        burst_last,
    output reg [ 2:0] burst_queue,
    input             burst_take
);

  `include "tf_defs.vh"

  localparam BEAT_ADDR_WIDTH = TF_AXI_ADDR_WIDTH - 5;
  localparam PAGE_BEAT_WIDTH = 7;
  localparam integer PAGE_BEAT_COUNT = TF_PAGE_BYTES / TF_AXI_BEAT_BYTES;
  localparam [PAGE_BEAT_WIDTH:0] PAGE_BEATS = PAGE_BEAT_COUNT[PAGE_BEAT_WIDTH:0];
  localparam [PAGE_BEAT_WIDTH:0] MAX_BURST = TF_AXI_MAX_BURST;

  reg  [ BEAT_ADDR_WIDTH-1:0] split_addr;
  reg  [TF_DMA_LEN_WIDTH-1:0] split_remaining;
  reg  [  TF_QUEUE_WIDTH-1:0] split_queue;

  wire                        split_load;
  wire                        split_more;
  wire                        split_source_valid;
  wire [ BEAT_ADDR_WIDTH-1:0] split_source_addr;
  wire [TF_DMA_LEN_WIDTH-1:0] split_source_beats;
  wire [  TF_QUEUE_WIDTH-1:0] split_source_queue;
  wire [   PAGE_BEAT_WIDTH:0] split_to_page_end;
  wire [   PAGE_BEAT_WIDTH:0] split_cap;
  wire                        split_fits;
  wire [                 4:0] split_length;

  assign split_load = !burst_valid || burst_take;
  assign split_more = (split_remaining != {TF_DMA_LEN_WIDTH{1'b0}});

  assign split_source_valid = split_more || request_valid;
  assign split_source_addr = split_more ? split_addr : request_addr;
  assign split_source_beats = split_more ? split_remaining : request_beats;
  assign split_source_queue = split_more ? split_queue : request_queue;

  assign request_take = split_load && !split_more && request_valid;

  // burst length
  assign split_to_page_end = PAGE_BEATS - {1'b0, split_source_addr[PAGE_BEAT_WIDTH-1:0]};
  assign split_cap = (split_to_page_end < MAX_BURST) ? split_to_page_end : MAX_BURST;
  assign split_fits = (split_source_beats <= {{(TF_DMA_LEN_WIDTH - PAGE_BEAT_WIDTH - 1) {1'b0}}, split_cap});
  assign split_length = split_fits ? split_source_beats[4:0] : split_cap[4:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_valid     <= 1'b0;
      split_remaining <= {TF_DMA_LEN_WIDTH{1'b0}};
    end else if (split_load) begin
      burst_valid <= split_source_valid;
      if (split_source_valid) begin
        split_remaining <= split_source_beats - {{(TF_DMA_LEN_WIDTH - 5) {1'b0}}, split_length};
      end
    end
  end

  always @(posedge clk) begin
    if (split_load && split_source_valid) begin
      burst_addr   <= split_source_addr;
      burst_length <= split_length;
      burst_last   <= split_fits;
      burst_queue  <= split_source_queue;
      split_addr   <= split_source_addr + {{(BEAT_ADDR_WIDTH - 5) {1'b0}}, split_length};
      split_queue  <= split_source_queue;
    end
  end

endmodule
