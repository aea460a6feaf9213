// Decides whether f1 i + f2 i^2 mod K is a permutation, without generating it.
// With 8 dividing K this holds exactly when f1 is coprime to K and every
// prime factor of K divides f2. We test the first with a binary greatest
// common divisor, one shift or subtract per cycle, and the second as
// f2^13 mod K = 0, with one multiply and a restoring reduction per power.
module tf_qpp_check (
    input             clk,
    input             rst_n,
    input             check_start,
    input      [13:0] check_k,
    input      [13:0] check_f1,
    input      [13:0] check_f2,
    output            check_busy,
    output reg        check_done,
    output reg        check_permutation
);

  `include "tf_defs.vh"

  localparam PRODUCT_WIDTH = 2 * TF_K_WIDTH;
  localparam SHIFT_WIDTH = 4;
  localparam POWER_WIDTH = 4;

  // No prime occurs more than 13 times in a K of at most 8,960, so f2^13
  // is a multiple of K exactly when f2 holds every prime factor of K.
  localparam [POWER_WIDTH-1:0] LAST_POWER = 4'd13;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_GCD = 3'd1;
  localparam [2:0] STATE_MULTIPLY = 3'd2;
  localparam [2:0] STATE_REDUCE = 3'd3;
  localparam [2:0] STATE_FINISH = 3'd4;

  reg  [              2:0] check_state;
  reg  [   TF_K_WIDTH-1:0] check_modulus;
  reg  [   TF_K_WIDTH-1:0] check_factor;
  reg  [   TF_K_WIDTH-1:0] gcd_a;
  reg  [   TF_K_WIDTH-1:0] gcd_b;
  reg                      check_coprime;
  reg  [PRODUCT_WIDTH-1:0] power_value;
  reg  [  POWER_WIDTH-1:0] power_count;
  reg  [  SHIFT_WIDTH-1:0] reduce_shift;

  // Reduction step
  wire [PRODUCT_WIDTH-1:0] reduce_divisor = {{TF_K_WIDTH{1'b0}}, check_modulus} << reduce_shift;
  wire                     reduce_take = power_value >= reduce_divisor;
  wire [PRODUCT_WIDTH-1:0] reduce_next = reduce_take ? power_value - reduce_divisor : power_value;

  // Greatest common divisor step
  wire                     gcd_a_zero = gcd_a == {TF_K_WIDTH{1'b0}};
  wire                     gcd_b_zero = gcd_b == {TF_K_WIDTH{1'b0}};
  wire                     gcd_a_larger = gcd_a >= gcd_b;

  assign check_busy = check_state != STATE_IDLE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_state <= STATE_IDLE;
      check_modulus <= {TF_K_WIDTH{1'b0}};
      check_factor <= {TF_K_WIDTH{1'b0}};
      gcd_a <= {TF_K_WIDTH{1'b0}};
      gcd_b <= {TF_K_WIDTH{1'b0}};
      check_coprime <= 1'b0;
      power_value <= {PRODUCT_WIDTH{1'b0}};
      power_count <= {POWER_WIDTH{1'b0}};
      reduce_shift <= {SHIFT_WIDTH{1'b0}};
      check_done <= 1'b0;
      check_permutation <= 1'b0;
    end else begin
      check_done <= 1'b0;
      case (check_state)
        STATE_IDLE: begin
          if (check_start) begin
            check_modulus <= check_k;
            check_factor <= check_f2;
            gcd_a <= check_f1;
            gcd_b <= check_k;
            check_permutation <= 1'b0;
            check_state <= STATE_GCD;
          end
        end

        STATE_GCD: begin
          if (gcd_a_zero || gcd_b_zero) begin
            check_coprime <= gcd_a_zero ? gcd_b == 1 : gcd_a == 1;
            power_value   <= {{TF_K_WIDTH{1'b0}}, check_factor};
            power_count   <= 4'd1;
            reduce_shift  <= TF_K_WIDTH - 1;
            check_state   <= STATE_REDUCE;
          end else if (!gcd_a[0] && !gcd_b[0]) begin
            check_coprime <= 1'b0;
            check_state   <= STATE_FINISH;
          end else if (!gcd_a[0]) begin
            gcd_a <= gcd_a >> 1;
          end else if (!gcd_b[0]) begin
            gcd_b <= gcd_b >> 1;
          end else if (gcd_a_larger) begin
            gcd_a <= gcd_a - gcd_b;
          end else begin
            gcd_b <= gcd_b - gcd_a;
          end
        end

        // power_value holds f2^power_count before its reduction
        STATE_REDUCE: begin
          power_value  <= reduce_next;
          reduce_shift <= reduce_shift - 1'b1;
          if (reduce_shift == {SHIFT_WIDTH{1'b0}}) begin
            check_state <= power_count == LAST_POWER ? STATE_FINISH : STATE_MULTIPLY;
          end
        end

        STATE_MULTIPLY: begin
          power_value  <= power_value[TF_K_WIDTH-1:0] * check_factor;
          power_count  <= power_count + 1'b1;
          reduce_shift <= TF_K_WIDTH - 1;
          check_state  <= STATE_REDUCE;
        end

        STATE_FINISH: begin
          check_permutation <= check_coprime && power_value == {PRODUCT_WIDTH{1'b0}};
          check_done <= 1'b1;
          check_state <= STATE_IDLE;
        end

        default: check_state <= STATE_IDLE;
      endcase
    end
  end

endmodule
