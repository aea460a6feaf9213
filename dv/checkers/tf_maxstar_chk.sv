// Cover points of the best-fit segment ends x1 (22) and x2 (58), bound into every tf_maxstar
package tf_maxstar_cover_pkg;
  longint at_x1;
  longint at_x2;
  bit reported;
endpackage

module tf_maxstar_chk #(
    parameter int WIDTH  = 13,
    parameter int MODULO = 1
) (
    input logic             clk,
    input logic             enable,
    input logic [      1:0] correction,
    input logic [WIDTH-1:0] a,
    input logic [WIDTH-1:0] b
);

  localparam int X1 = 22;
  localparam int X2 = 58;

  // The modulo variant compares on the wrapped difference, the other on the signed one
  logic signed [WIDTH:0] difference;
  int magnitude;

  always_comb begin
    if (MODULO != 0) difference = (WIDTH + 1)'($signed(a - b));
    else difference = $signed({a[WIDTH-1], a}) - $signed({b[WIDTH-1], b});
    magnitude = difference < 0 ? -int'(difference) : int'(difference);
  end

  wire best_fit = enable && correction[1];

  always @(posedge clk) begin
    if (best_fit && magnitude == X1) tf_maxstar_cover_pkg::at_x1++;
    if (best_fit && magnitude == X2) tf_maxstar_cover_pkg::at_x2++;
  end

  cover property (@(posedge clk) best_fit && magnitude == X1);
  cover property (@(posedge clk) best_fit && magnitude == X2);

  // One instance reports the totals; +cover_x1_x2 makes a missing point a failure
  final begin
    if (!tf_maxstar_cover_pkg::reported) begin
      tf_maxstar_cover_pkg::reported = 1;
      $display("max* best fit: %0d evaluations at x1 = 22, %0d at x2 = 58",
               tf_maxstar_cover_pkg::at_x1, tf_maxstar_cover_pkg::at_x2);
      if ($test$plusargs("cover_x1_x2") &&
          (tf_maxstar_cover_pkg::at_x1 == 0 || tf_maxstar_cover_pkg::at_x2 == 0))
        $display("FAIL max* cover: x1 or x2 never reached");
    end
  end

endmodule

bind tf_maxstar tf_maxstar_chk #(
    .WIDTH (WIDTH),
    .MODULO(MODULO)
) u_maxstar_chk (
    .clk       (clk),
    .enable    (enable),
    .correction(correction),
    .a         (a),
    .b         (b)
);
