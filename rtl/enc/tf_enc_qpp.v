// QPP positions pi(8t + j) for the eight lanes j of group t. Each lane steps
// by its own gap, pi(i + 8) = pi(i) + g(i), and every gap grows by the same
// 128 f2, all modulo K, so a group costs one modular add per lane and value.
// Setup walks the first sixteen positions with the unit recursion to seed the
// lanes and doubles 2 f2 six times for the gap step.
module tf_enc_qpp (
    input          clk,
    input          rst_n,
    input          qpp_start,
    input  [ 13:0] qpp_k,
    input  [ 13:0] qpp_f1,
    input  [ 13:0] qpp_f2,
    output         qpp_ready,
    input          qpp_advance,
    output [111:0] qpp_positions
);

  `include "tf_defs.vh"

  localparam LANES = 8;
  localparam VALUE_WIDTH = TF_K_WIDTH + 1;
  localparam SEED_STEPS = 16;
  localparam DOUBLINGS = 6;
  localparam [4:0] SEED_LAST = SEED_STEPS - 1;
  localparam [4:0] DOUBLE_LAST = DOUBLINGS - 1;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_REDUCE = 2'd1;
  localparam [1:0] STATE_SEED = 2'd2;
  localparam [1:0] STATE_RUN = 2'd3;

  reg     [           1:0] qpp_state;
  reg     [TF_K_WIDTH-1:0] qpp_modulus;
  reg     [TF_K_WIDTH-1:0] qpp_f1_q;
  reg     [TF_K_WIDTH-1:0] qpp_f2_q;
  reg     [           4:0] seed_count;
  reg     [TF_K_WIDTH-1:0] seed_position;
  reg     [TF_K_WIDTH-1:0] seed_gap;
  reg     [TF_K_WIDTH-1:0] seed_step;
  reg     [TF_K_WIDTH-1:0] lane_step;
  reg     [TF_K_WIDTH-1:0] lane_position [0:LANES-1];
  reg     [TF_K_WIDTH-1:0] lane_gap      [0:LANES-1];
  integer                  lane;

  // add and subtract modulo K
  function automatic [TF_K_WIDTH-1:0] add_mod;
    input [TF_K_WIDTH-1:0] a;
    input [TF_K_WIDTH-1:0] b;
    input [TF_K_WIDTH-1:0] modulus;
    reg [VALUE_WIDTH-1:0] sum;
    reg [VALUE_WIDTH-1:0] reduced;
    begin
      sum = {1'b0, a} + {1'b0, b};
      reduced = sum - {1'b0, modulus};
      add_mod = reduced[VALUE_WIDTH-1] ? sum[TF_K_WIDTH-1:0] : reduced[TF_K_WIDTH-1:0];
    end
  endfunction

  function automatic [TF_K_WIDTH-1:0] sub_mod;
    input [TF_K_WIDTH-1:0] a;
    input [TF_K_WIDTH-1:0] b;
    input [TF_K_WIDTH-1:0] modulus;
    reg [VALUE_WIDTH-1:0] difference;
    begin
      difference = {1'b0, a} - {1'b0, b};
      sub_mod = difference[VALUE_WIDTH-1] ? difference[TF_K_WIDTH-1:0] + modulus :
          difference[TF_K_WIDTH-1:0];
    end
  endfunction

  assign qpp_ready = (qpp_state == STATE_RUN);

  genvar output_lane;
  generate
    for (output_lane = 0; output_lane < LANES; output_lane = output_lane + 1) begin : g_output
      assign qpp_positions[TF_K_WIDTH*output_lane+:TF_K_WIDTH] = lane_position[output_lane];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qpp_state     <= STATE_IDLE;
      qpp_modulus   <= {TF_K_WIDTH{1'b0}};
      qpp_f1_q      <= {TF_K_WIDTH{1'b0}};
      qpp_f2_q      <= {TF_K_WIDTH{1'b0}};
      seed_count    <= 5'd0;
      seed_position <= {TF_K_WIDTH{1'b0}};
      seed_gap      <= {TF_K_WIDTH{1'b0}};
      seed_step     <= {TF_K_WIDTH{1'b0}};
      lane_step     <= {TF_K_WIDTH{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lane_position[lane] <= {TF_K_WIDTH{1'b0}};
        lane_gap[lane]      <= {TF_K_WIDTH{1'b0}};
      end
    end else if (qpp_start) begin
      qpp_state   <= STATE_REDUCE;
      qpp_modulus <= qpp_k;
      qpp_f1_q    <= qpp_f1;
      qpp_f2_q    <= qpp_f2;
    end else begin
      case (qpp_state)
        // gap g(0) = f1 + f2 and its step 2 f2, both below 2 K
        STATE_REDUCE: begin
          seed_gap      <= add_mod(qpp_f1_q, qpp_f2_q, qpp_modulus);
          seed_step     <= add_mod(qpp_f2_q, qpp_f2_q, qpp_modulus);
          lane_step     <= add_mod(qpp_f2_q, qpp_f2_q, qpp_modulus);
          seed_position <= {TF_K_WIDTH{1'b0}};
          seed_count    <= 5'd0;
          qpp_state     <= STATE_SEED;
        end

        // positions 0 to 7 seed the lanes, 8 to 15 give their gaps
        STATE_SEED: begin
          seed_position <= add_mod(seed_position, seed_gap, qpp_modulus);
          seed_gap      <= add_mod(seed_gap, seed_step, qpp_modulus);
          seed_count    <= seed_count + 5'd1;
          for (lane = 0; lane < LANES; lane = lane + 1) begin
            if (seed_count == lane[4:0]) begin
              lane_position[lane] <= seed_position;
            end
            if (seed_count == lane[4:0] + LANES[4:0]) begin
              lane_gap[lane] <= sub_mod(seed_position, lane_position[lane], qpp_modulus);
            end
          end
          if (seed_count <= DOUBLE_LAST) begin
            lane_step <= add_mod(lane_step, lane_step, qpp_modulus);
          end
          if (seed_count == SEED_LAST) begin
            qpp_state <= STATE_RUN;
          end
        end

        STATE_RUN: begin
          if (qpp_advance) begin
            for (lane = 0; lane < LANES; lane = lane + 1) begin
              lane_position[lane] <= add_mod(lane_position[lane], lane_gap[lane], qpp_modulus);
              lane_gap[lane]      <= add_mod(lane_gap[lane], lane_step, qpp_modulus);
            end
          end
        end

        default: qpp_state <= STATE_IDLE;
      endcase
    end
  end

endmodule
