// Formal harness of tf_fifo at depths 1, 3 and 4, each against a shift
// register of the same depth. Pushes, pops and clears are free.
module tf_fifo_formal (
    input       clk,
    input [2:0] in_valid,
    input [7:0] in_data,
    input [2:0] out_ready,
    input [2:0] clear
);

  localparam WIDTH = 8;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  genvar size;
  generate
    for (size = 0; size < 3; size = size + 1) begin : g_fifo
      localparam DEPTH = (size == 0) ? 1 : size + 2;
      localparam COUNT_WIDTH = $clog2(DEPTH + 1);

      wire                   fifo_in_ready;
      wire                   fifo_out_valid;
      wire [      WIDTH-1:0] fifo_out_data;
      wire [COUNT_WIDTH-1:0] fifo_count;

      tf_fifo #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) dut (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear[size]),
          .in_valid (in_valid[size]),
          .in_ready (fifo_in_ready),
          .in_data  (in_data),
          .out_valid(fifo_out_valid),
          .out_ready(out_ready[size]),
          .out_data (fifo_out_data),
          .count    (fifo_count)
      );

      // reference queue, entry 0 is the head
      reg  [      WIDTH-1:0] model_entry[0:DEPTH-1];
      reg  [COUNT_WIDTH-1:0] model_count;
      wire                   model_push = in_valid[size] && model_count != DEPTH;
      wire                   model_pop = out_ready[size] && model_count != 0;
      integer                entry;

      always @(posedge clk) begin
        if (!rst_n || clear[size]) begin
          model_count <= {COUNT_WIDTH{1'b0}};
        end else begin
          model_count <= model_count + model_push - model_pop;
          for (entry = 0; entry < DEPTH; entry = entry + 1) begin
            if (model_pop) begin
              if (entry + 1 < DEPTH) model_entry[entry] <= model_entry[entry+1];
              if (model_push && entry + 1 == model_count) model_entry[entry] <= in_data;
            end else if (model_push && entry == model_count) begin
              model_entry[entry] <= in_data;
            end
          end
        end
      end

      // every pushed word comes out once, in push order, and the flags and
      // count follow the reference
      always @(posedge clk) begin
        if (rst_n) begin
          assert (fifo_count == model_count);
          assert (fifo_in_ready == (model_count != DEPTH));
          assert (fifo_out_valid == (model_count != 0));
          assert (!fifo_out_valid || fifo_out_data == model_entry[0]);
        end
      end
    end
  endgenerate

endmodule
