// Protocol and storage invariants of tf_map, bound into every instance
module tf_map_chk (
    input logic clk,
    input logic rst_n,
    input logic stall,
    input logic enable,
    input logic map_start,
    input logic map_busy,
    input logic map_done,
    input logic map_accept,
    input logic map_decoder_r,
    input logic [5:0] map_drain,
    input logic map_read_valid,
    input logic map_read_segment,
    input logic [10:0] map_read_step,
    input logic map_out_valid,
    input logic [27:0] map_out_tag,
    input logic [207:0] map_beta_out,
    input logic bound_beta_read,
    input logic bound_alpha_read,
    input logic bound_beta_write,
    input logic bound_alpha_write,
    input logic bound_read_enable,
    input logic bound_write_enable,
    input logic [6:0] bound_read_address,
    input logic [6:0] bound_write_address,
    input logic [25:0] beta_acs_token,
    input logic [11:0] alpha_buf_token
);

  localparam BOUND_DEPTH = 74;

  wire buffer_write = enable && beta_acs_token[0];
  wire [5:0] buffer_write_address = beta_acs_token[25:20];
  wire buffer_read = enable && alpha_buf_token[0];
  wire [5:0] buffer_read_address = alpha_buf_token[11:6];

  // Window buffer words written and not yet read
  logic [63:0] buffer_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_pending <= '0;
    end else begin
      if (buffer_read) buffer_pending[buffer_read_address] <= 1'b0;
      if (buffer_write) buffer_pending[buffer_write_address] <= 1'b1;
    end
  end

  // Half-iteration count of each decoder when a boundary word was written
  logic [7:0] decoder_pass[2];
  logic [7:0] bound_written[BOUND_DEPTH];
  logic [BOUND_DEPTH-1:0] bound_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoder_pass[0] <= 8'd1;
      decoder_pass[1] <= 8'd1;
      bound_valid <= '0;
    end else if (enable) begin
      if (map_done) decoder_pass[map_decoder_r] <= decoder_pass[map_decoder_r] + 8'd1;
      if (bound_write_enable && bound_write_address < BOUND_DEPTH) begin
        bound_written[bound_write_address] <= decoder_pass[map_decoder_r];
        bound_valid[bound_write_address]   <= 1'b1;
      end
    end
  end

  wire bound_read_fresh = bound_read_address < BOUND_DEPTH && bound_valid[bound_read_address] &&
      bound_written[bound_read_address] + 8'd1 == decoder_pass[map_decoder_r];

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Host side
  start_while_idle :
  assert property (map_start && !stall |-> !map_busy);
  read_while_busy :
  assert property (map_read_valid && !stall |-> map_busy);
  out_while_busy :
  assert property (map_out_valid && !stall |-> map_busy);
  done_ends_busy :
  assert property (map_done && !stall |=> !map_busy);
  outputs_known :
  assert property (map_busy |-> !$isunknown({map_read_valid, map_out_valid, map_done}));
  read_known :
  assert property (map_read_valid |-> !$isunknown({map_read_segment, map_read_step}));
  tag_known :
  assert property (map_out_valid |-> !$isunknown(map_out_tag));

  // A stalled cycle changes nothing
  frozen_in_stall :
  assert property (stall |=> $stable(
      {
        map_read_valid,
        map_read_segment,
        map_read_step,
        map_out_valid,
        map_out_tag,
        map_busy,
        map_done
      }
  ));

  // The exported beta changes only at the end of a half-iteration
  export_beta_held :
  assert property (map_busy && !(enable && map_drain == 6'd1) |=> $stable(map_beta_out));

  // Boundary RAM ports
  one_bound_read :
  assert property (enable |-> !(bound_beta_read && bound_alpha_read));
  one_bound_write :
  assert property (enable |-> !(bound_beta_write && bound_alpha_write));
  bound_no_collision :
  assert property (bound_read_enable && bound_write_enable |-> bound_read_address != bound_write_address);
  bound_write_in_range :
  assert property (bound_write_enable |-> bound_write_address < BOUND_DEPTH);
  bound_read_previous :
  assert property (bound_read_enable |-> bound_read_fresh);

  // Window buffer: each word is written once and read once before reuse
  buffer_no_collision :
  assert property (buffer_read && buffer_write |-> buffer_read_address != buffer_write_address);
  buffer_no_overwrite :
  assert property (buffer_write |-> !buffer_pending[buffer_write_address]);
  buffer_read_written :
  assert property (buffer_read |-> buffer_pending[buffer_read_address]);
  buffer_empty_at_done :
  assert property (map_done |-> buffer_pending == '0);

endmodule

bind tf_map tf_map_chk u_map_chk (.*);
