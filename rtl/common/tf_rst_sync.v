// Asynchronous assert, synchronous release
module tf_rst_sync (
    input  clk,
    input  rst_n_in,
    output rst_n_out
);

  reg release_s1;
  reg release_s2;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      release_s1 <= 1'b0;
      release_s2 <= 1'b0;
    end else begin
      release_s1 <= 1'b1;
      release_s2 <= release_s1;
    end
  end

  assign rst_n_out = release_s2;

endmodule
