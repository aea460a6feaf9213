// Formal harness of tf_dma_split. Requests are free apart from what the
// region check guarantees, and the grant comes only with a burst.
module tf_dma_split_formal (
    input        clk,
    input        request_valid,
    input [ 2:0] request_queue,
    input [34:0] request_addr,
    input [11:0] request_beats,
    input        burst_take
);

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire        request_take;
  wire        burst_valid;
  wire [34:0] burst_addr;
  wire [ 4:0] burst_length;
  wire        burst_last;
  wire [ 2:0] burst_queue;

  // A checked request has beats and ends inside the 40-bit space.
  wire [35:0] request_end = {1'b0, request_addr} + {24'd0, request_beats};

  always @(*) begin
    assume (!request_valid || (request_beats != 12'd0 && !request_end[35]));
    assume (!burst_take || burst_valid);
  end

  tf_dma_split dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .request_valid(request_valid),
      .request_take (request_take),
      .request_queue(request_queue),
      .request_addr (request_addr),
      .request_beats(request_beats),
      .burst_valid  (burst_valid),
      .burst_addr   (burst_addr),
      .burst_length (burst_length),
      .burst_last   (burst_last),
      .burst_queue  (burst_queue),
      .burst_take   (burst_take)
  );

  // span {queue, first beat, end beat} of the request being cut and of the
  // request the waiting burst belongs to
  reg  [73:0] tail_span;
  reg  [73:0] burst_span;
  wire [73:0] taken_span = {request_queue, request_addr, request_end};
  wire        split_more = dut.split_remaining != 12'd0;

  always @(posedge clk) begin
    if ((!burst_valid || burst_take) && (split_more || request_valid)) begin
      tail_span  <= split_more ? tail_span : taken_span;
      burst_span <= split_more ? tail_span : taken_span;
    end
  end

  wire [ 2:0] tail_queue = tail_span[73:71];
  wire [34:0] tail_first = tail_span[70:36];
  wire [35:0] tail_end = tail_span[35:0];
  wire [ 2:0] span_queue = burst_span[73:71];
  wire [34:0] span_first = burst_span[70:36];
  wire [35:0] span_end = burst_span[35:0];
  wire [35:0] burst_end = {1'b0, burst_addr} + {31'd0, burst_length};

  always @(*) begin
    if (rst_n) begin
      // the rest of the request still to cut
      if (split_more) begin
        a_tail :
        assert (dut.split_queue == tail_queue && dut.split_addr >= tail_first && !tail_end[35] &&
            {1'b0, dut.split_addr} + {24'd0, dut.split_remaining} == tail_end);
      end
      // every burst lies inside its request, 1 to 16 beats in one 4 KB page,
      // and the last one ends the request
      if (burst_valid) begin
        a_burst_inside :
        assert (burst_queue == span_queue && burst_addr >= span_first && burst_end <= span_end &&
            !span_end[35]);
        a_burst_shape :
        assert (burst_length != 5'd0 && burst_length <= 5'd16 &&
            {1'b0, burst_addr[6:0]} + {3'd0, burst_length} <= 8'd128);
        a_burst_last : assert (burst_last == (burst_end == span_end));
        a_burst_tail : assert (burst_last || (split_more && dut.split_addr == burst_end[34:0]));
      end
    end
  end

endmodule
