// Lane order of the entries of one FIFO in one cycle, for the formal harness
//
// ranks counts the hits one lane after the other. When the lane ranks given
// in lane_rank equal those counts, the columns reached from base by them must
// be exactly the first arrivals columns, each with the entry of its rank
// (order_ok). That holds for every input, which the rank proof shows once on
// free inputs, so the column proof may take it as given for every FIFO.
module tf_ilv_net_rank_formal #(
    parameter LANES = 16,
    parameter WIDTH = 1,
    parameter COUNT_WIDTH = 7,
    localparam COLUMN_WIDTH = (LANES > 1) ? $clog2(LANES) : 1,
    localparam RANK_WIDTH = COLUMN_WIDTH + 1,
    localparam integer COLUMNS = 1 << COLUMN_WIDTH
) (
    input      [            LANES-1:0] hit,
    input      [      LANES*WIDTH-1:0] data,
    input      [     COLUMN_WIDTH-1:0] base,
    input      [ LANES*RANK_WIDTH-1:0] lane_rank,
    output reg [      COUNT_WIDTH-1:0] arrivals,
    output reg [LANES*COUNT_WIDTH-1:0] ranks,
    output reg [    COLUMNS*WIDTH-1:0] ranked,
    output reg                         order_ok
);

  reg     [COLUMN_WIDTH-1:0] distance;
  reg     [ COLUMN_WIDTH-1:0] lane_column;
  reg                        ranks_match;
  reg                        found;
  reg     [       WIDTH-1:0] value;
  reg                        columns_ok;
  integer                    lane;
  integer                    column;

  always @(*) begin
    arrivals = {COUNT_WIDTH{1'b0}};
    ranked = {(COLUMNS * WIDTH) {1'b0}};
    ranks_match = 1'b1;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      ranks[lane*COUNT_WIDTH+:COUNT_WIDTH] = arrivals;
      if (lane_rank[lane*RANK_WIDTH+:RANK_WIDTH] != arrivals) ranks_match = 1'b0;
      if (hit[lane]) begin
        ranked[arrivals[COLUMN_WIDTH-1:0]*WIDTH+:WIDTH] = data[lane*WIDTH+:WIDTH];
        arrivals = arrivals + 1'b1;
      end
    end

    // columns as the network forms them from the given ranks
    columns_ok = 1'b1;
    for (column = 0; column < COLUMNS; column = column + 1) begin
      distance = column[COLUMN_WIDTH-1:0] - base;
      found = 1'b0;
      value = {WIDTH{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lane_column = base + lane_rank[lane*RANK_WIDTH+:COLUMN_WIDTH];
        if (hit[lane] && (lane_column == column[COLUMN_WIDTH-1:0])) begin
          found = 1'b1;
          value = value | data[lane*WIDTH+:WIDTH];
        end
      end
      if (found != (distance < arrivals)) columns_ok = 1'b0;
      if (found && value != ranked[distance*WIDTH+:WIDTH]) columns_ok = 1'b0;
    end

    order_ok = !ranks_match || columns_ok;
  end

endmodule
