// Read deferral of tf_dma. While an engine waits for its input, the bursts
// of the table loaders go out only while fewer than TABLE_BEATS read beats
// are outstanding, so the R channel is never oversubscribed and the load
// path, which is not held, gets its beats at the plain latency. Among
// themselves the table clients go in the order their loads started, and a
// burst that has waited DEFER_LIMIT cycles is no longer held.
module tf_dma_defer #(
    parameter CLIENTS = 9,
    parameter [CLIENTS-1:0] DEFER_MASK = 9'b011110000,
    parameter BEATS_WIDTH = 9,
    parameter TABLE_BEATS = 96,
    parameter DEFER_LIMIT = 512
) (
    input clk,
    input rst_n,

    input eng_waiting,

    // client requests and their last answer beats, looked at for the
    // deferred clients only
    /* verilator lint_off UNUSEDSIGNAL */
    input [CLIENTS-1:0] request_accept,
    input [CLIENTS-1:0] answer_last,

    // read beats granted and not yet arrived
    input [BEATS_WIDTH-1:0] beats_outstanding,

    // bursts towards the arbiter
    input  [CLIENTS-1:0] burst_ready,
    input  [CLIENTS-1:0] burst_granted,
    /* verilator lint_on UNUSEDSIGNAL */
    output [CLIENTS-1:0] burst_request
);

  localparam OPEN_WIDTH = 4;
  localparam WAIT_WIDTH = $clog2(DEFER_LIMIT + 1);
  localparam [WAIT_WIDTH-1:0] WAIT_LIMIT = DEFER_LIMIT;
  localparam [WAIT_WIDTH-1:0] WAIT_ONE = 1;
  localparam [OPEN_WIDTH-1:0] OPEN_ONE = 1;
  localparam [BEATS_WIDTH-1:0] BEATS_LIMIT = TABLE_BEATS;

  // engine state, registered at the boundary
  reg defer_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      defer_active <= 1'b0;
    end else begin
      defer_active <= eng_waiting;
    end
  end

  wire                       channel_full = (beats_outstanding >= BEATS_LIMIT);

  // load starts and age order, used for the deferred clients only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        CLIENTS-1:0] defer_start;
  wire [CLIENTS*CLIENTS-1:0] defer_older;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        CLIENTS-1:0] defer_held;

  genvar client;
  genvar other;
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_client
      if (DEFER_MASK[client]) begin : g_deferred
        reg [OPEN_WIDTH-1:0] open_count;
        reg [WAIT_WIDTH-1:0] wait_count;

        // A client starts a load when a request comes with none open.
        assign defer_start[client] = request_accept[client] && (open_count == {OPEN_WIDTH{1'b0}});

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            open_count <= {OPEN_WIDTH{1'b0}};
          end else begin
            open_count <= open_count + (request_accept[client] ? OPEN_ONE : {OPEN_WIDTH{1'b0}}) -
                (answer_last[client] ? OPEN_ONE : {OPEN_WIDTH{1'b0}});
          end
        end

        // cycles waited by the burst at the head
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            wait_count <= {WAIT_WIDTH{1'b0}};
          end else if (!burst_ready[client] || burst_granted[client]) begin
            wait_count <= {WAIT_WIDTH{1'b0}};
          end else if (wait_count != WAIT_LIMIT) begin
            wait_count <= wait_count + WAIT_ONE;
          end
        end

        wire older_ready = |(defer_older[client*CLIENTS+:CLIENTS] & burst_ready & DEFER_MASK);

        assign defer_held[client] = defer_active && (wait_count != WAIT_LIMIT) &&
            (channel_full || older_ready);
      end else begin : g_free
        assign defer_start[client] = 1'b0;
        assign defer_held[client]  = 1'b0;
      end
    end

    // Bit client * CLIENTS + other is set when other started its load first.
    // Loads that start in one cycle are ordered by client number.
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_row
      assign defer_older[client*CLIENTS+client] = 1'b0;
      for (other = client + 1; other < CLIENTS; other = other + 1) begin : g_pair
        if (DEFER_MASK[client] && DEFER_MASK[other]) begin : g_age
          reg first_older;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              first_older <= 1'b1;
            end else if (defer_start[other]) begin
              first_older <= 1'b1;
            end else if (defer_start[client]) begin
              first_older <= 1'b0;
            end
          end

          assign defer_older[other*CLIENTS+client] = first_older;
          assign defer_older[client*CLIENTS+other] = !first_older;
        end else begin : g_none
          assign defer_older[other*CLIENTS+client] = 1'b0;
          assign defer_older[client*CLIENTS+other] = 1'b0;
        end
      end
    end
  endgenerate

  assign burst_request = burst_ready & ~defer_held;

endmodule
