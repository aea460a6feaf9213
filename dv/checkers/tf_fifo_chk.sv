// Handshake and occupancy rules for tf_fifo
module tf_fifo_chk #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input                   clk,
    input                   rst_n,
    input                   clear,
    input                   in_valid,
    input                   in_ready,
    input [      WIDTH-1:0] in_data,
    input                   out_valid,
    input                   out_ready,
    input [      WIDTH-1:0] out_data,
    input [COUNT_WIDTH-1:0] count
);

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // Registers start random, and a reset that is low from time zero takes
  // effect only at the first edge, so checks start after that edge.
  bit  reset_applied = 1'b0;
  always @(posedge clk) if (!rst_n) reset_applied <= 1'b1;

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_applied) !rst_n |-> !in_valid)
  else $error("tf_fifo pushed in reset");

  // flags against occupancy
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_applied) count <= DEPTH)
  else $error("tf_fifo count %0d above depth %0d", count, DEPTH);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_applied) (count == DEPTH) |-> !in_ready)
  else $error("tf_fifo ready while full");

  a_ready_when_not_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_applied) (count < DEPTH) |-> in_ready)
  else $error("tf_fifo not ready with %0d of %0d entries", count, DEPTH);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_applied) (count == 0) |-> !out_valid)
  else $error("tf_fifo valid while empty");

  a_valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_applied) (count != 0) |-> out_valid)
  else $error("tf_fifo not valid with %0d entries", count);

  // occupancy steps
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_applied) !clear |=> (32'(count) == 32'($past(
      count
  )) + 32'($past(
      push
  )) - 32'($past(
      pop
  ))))
  else $error("tf_fifo count stepped wrongly to %0d", count);

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_applied) clear |=> (count == 0))
  else $error("tf_fifo not empty after clear");

  // Nothing lost or duplicated: every pushed word comes out once, in push
  // order. The reference queue is the same rule as dv/formal/fifo.
  logic [WIDTH-1:0] expected_entry[$];
  logic [WIDTH-1:0] expected_head;
  int unsigned expected_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || clear) begin
      expected_entry.delete();
    end else begin
      if (pop && expected_entry.size() != 0) void'(expected_entry.pop_front());
      if (push) expected_entry.push_back(in_data);
    end
    expected_count <= expected_entry.size();
    expected_head  <= (expected_entry.size() != 0) ? expected_entry[0] : '0;
  end

  a_count_follows_reference :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_applied)
      32'(count) == expected_count && in_ready == (expected_count != DEPTH) &&
      out_valid == (expected_count != 0))
  else $error("tf_fifo holds %0d entries, %0d pushed and not popped", count, expected_count);

  a_head_in_push_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_applied)
      out_valid |-> out_data == expected_head)
  else $error("tf_fifo head %0h is not the oldest pushed word %0h", out_data, expected_head);

  // head entry holds until popped
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_applied)
      (out_valid && !out_ready && !clear) |=> (out_valid && out_data == $past(
      out_data
  )))
  else $error("tf_fifo head entry changed without a pop");

endmodule

bind tf_fifo tf_fifo_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_tf_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
