// Client arbiter of tf_dma. The load path wins whenever it requests, and the
// other clients are served round robin from the one after the last served.
// The round-robin mask is kept in flops so the grant is two levels of
// find-first deep.
module tf_dma_arb #(
    parameter REQUESTERS = 8,
    parameter INDEX_WIDTH = 3,
    parameter PRIORITY_INDEX = 1
) (
    input                        clk,
    input                        rst_n,
    input      [ REQUESTERS-1:0] request,
    input                        advance,
    output     [ REQUESTERS-1:0] grant,
    output reg [INDEX_WIDTH-1:0] grant_index,
    output                       grant_valid
);

  localparam [REQUESTERS-1:0] PRIORITY_BIT = {{(REQUESTERS - 1) {1'b0}}, 1'b1} << PRIORITY_INDEX;
  localparam [REQUESTERS-1:0] ONE = {{(REQUESTERS - 1) {1'b0}}, 1'b1};

  reg  [REQUESTERS-1:0] arb_mask;

  wire [REQUESTERS-1:0] arb_others;
  wire [REQUESTERS-1:0] arb_masked;
  wire [REQUESTERS-1:0] arb_first_masked;
  wire [REQUESTERS-1:0] arb_first_any;
  wire                  arb_priority;

  assign arb_priority = |(request & PRIORITY_BIT);
  assign arb_others = request & ~PRIORITY_BIT;
  assign arb_masked = arb_others & arb_mask;
  assign arb_first_masked = arb_masked & (~arb_masked + ONE);
  assign arb_first_any = arb_others & (~arb_others + ONE);

  assign grant = arb_priority ? PRIORITY_BIT : (|arb_masked) ? arb_first_masked : arb_first_any;
  assign grant_valid = |request;

  integer index;
  always @(*) begin
    grant_index = {INDEX_WIDTH{1'b0}};
    for (index = 0; index < REQUESTERS; index = index + 1) begin
      if (grant[index]) begin
        grant_index = grant_index | index[INDEX_WIDTH-1:0];
      end
    end
  end

  // The mask moves past a round-robin winner only, so a burst of load path
  // grants leaves the order of the others unchanged.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_mask <= {REQUESTERS{1'b1}};
    end else if (advance && grant_valid && !arb_priority) begin
      arb_mask <= ~(grant | (grant - ONE));
    end
  end

endmodule
