// Round-robin merge of the end ports
module tf_end_merge #(
    parameter SOURCES = 3
) (
    input clk,
    input rst_n,

    // sources, source i in slice i
    input  [   SOURCES-1:0] src_end_valid,
    output [   SOURCES-1:0] src_end_ready,
    input  [ SOURCES*7-1:0] src_end_handle,
    input  [ SOURCES*4-1:0] src_end_status,
    input  [ SOURCES*5-1:0] src_end_half_iterations,
    input  [SOURCES*32-1:0] src_end_cycles,
    input  [SOURCES*32-1:0] src_end_used_cycles,

    // merged port
    output        end_valid,
    input         end_ready,
    output [ 6:0] end_handle,
    output [ 3:0] end_status,
    output [ 4:0] end_half_iterations,
    output [31:0] end_cycles,
    output [31:0] end_used_cycles
);

  localparam INDEX_WIDTH = $clog2(SOURCES);

  integer                   source;

  // grant, held until taken
  reg                       merge_held;
  reg     [INDEX_WIDTH-1:0] merge_held_index;
  reg     [INDEX_WIDTH-1:0] merge_last;
  reg                       merge_pick_valid;
  reg     [INDEX_WIDTH-1:0] merge_pick_index;
  reg     [  INDEX_WIDTH:0] merge_sum;
  reg     [INDEX_WIDTH-1:0] merge_candidate;
  // granted source
  wire    [INDEX_WIDTH-1:0] merge_index = merge_held ? merge_held_index : merge_pick_index;

  // Round robin from the source after the last one served. The sum wraps by
  // a subtract because SOURCES need not be a power of two.
  always @(*) begin
    merge_pick_valid = 1'b0;
    merge_pick_index = {INDEX_WIDTH{1'b0}};
    for (source = SOURCES; source >= 1; source = source - 1) begin
      merge_sum = {1'b0, merge_last} + source[INDEX_WIDTH:0];
      if (merge_sum >= SOURCES[INDEX_WIDTH:0]) begin
        merge_sum = merge_sum - SOURCES[INDEX_WIDTH:0];
      end
      merge_candidate = merge_sum[INDEX_WIDTH-1:0];
      if (src_end_valid[merge_candidate]) begin
        merge_pick_valid = 1'b1;
        merge_pick_index = merge_candidate;
      end
    end
  end

  assign end_valid = merge_held || merge_pick_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_held <= 1'b0;
      merge_held_index <= {INDEX_WIDTH{1'b0}};
      merge_last <= {INDEX_WIDTH{1'b0}};
    end else begin
      if (end_valid && end_ready) begin
        merge_held <= 1'b0;
        merge_last <= merge_index;
      end else if (end_valid) begin
        merge_held <= 1'b1;
        merge_held_index <= merge_index;
      end
    end
  end

  genvar port;
  generate
    for (port = 0; port < SOURCES; port = port + 1) begin : g_ready
      assign src_end_ready[port] = end_ready && end_valid && (merge_index == port);
    end
  endgenerate

  assign end_handle = src_end_handle[7*merge_index+:7];
  assign end_status = src_end_status[4*merge_index+:4];
  assign end_half_iterations = src_end_half_iterations[5*merge_index+:5];
  assign end_cycles = src_end_cycles[32*merge_index+:32];
  assign end_used_cycles = src_end_used_cycles[32*merge_index+:32];

endmodule
