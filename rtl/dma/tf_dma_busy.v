// Open requests per queue. Each client port counts its accepted requests of
// every queue until they are answered, and a queue is busy while any of the
// counts is non-zero.
module tf_dma_busy #(
    parameter PORTS = 16,
    parameter COUNT_WIDTH = 4
) (
    input                clk,
    input                rst_n,
    input  [  PORTS-1:0] accept_valid,
    input  [PORTS*3-1:0] accept_queue,
    input  [  PORTS-1:0] answer_valid,
    input  [PORTS*3-1:0] answer_queue,
    output [      8-1:0] dma_queue_busy
);

  `include "tf_defs.vh"

  localparam [COUNT_WIDTH-1:0] COUNT_ONE = 1;

  wire [PORTS*TF_QUEUES-1:0] busy_open;

  genvar port;
  genvar queue;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      for (queue = 0; queue < TF_QUEUES; queue = queue + 1) begin : g_queue
        localparam [TF_QUEUE_WIDTH-1:0] QUEUE_INDEX = queue;
        reg  [COUNT_WIDTH-1:0] busy_count;
        wire                   busy_up;
        wire                   busy_down;

        assign busy_up = accept_valid[port] && (accept_queue[TF_QUEUE_WIDTH*port+:TF_QUEUE_WIDTH] == QUEUE_INDEX);
        assign busy_down = answer_valid[port] && (answer_queue[TF_QUEUE_WIDTH*port+:TF_QUEUE_WIDTH] == QUEUE_INDEX);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            busy_count <= {COUNT_WIDTH{1'b0}};
          end else if (busy_up != busy_down) begin
            busy_count <= busy_up ? busy_count + COUNT_ONE : busy_count - COUNT_ONE;
          end
        end

        assign busy_open[TF_QUEUES*port+queue] = (busy_count != {COUNT_WIDTH{1'b0}});
      end
    end

    for (queue = 0; queue < TF_QUEUES; queue = queue + 1) begin : g_busy
      wire [PORTS-1:0] open_ports;
      for (port = 0; port < PORTS; port = port + 1) begin : g_gather
        assign open_ports[port] = busy_open[TF_QUEUES*port+queue];
      end
      assign dma_queue_busy[queue] = |open_ports;
    end
  endgenerate

endmodule
