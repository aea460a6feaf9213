// Dispatch charge of a fired job, in two stages from the cycle after the
// fire. We charge a decode per half-iteration, or for its load path when its
// input comes through a circular buffer and that takes longer, an encode
// K / 8 + ceil(E / 8) and a demap its symbol count E / 2b. The first stage
// registers the operands and the load-path sum, the second the product and
// the larger of the two decode estimates.
module tf_sch_charge #(
    parameter JOB_WIDTH = 744,
    parameter CHARGE_WIDTH = 19
) (
    input clk,
    input rst_n,

    input                 start,
    // only the fields of the charge are read
    /* verilator lint_off UNUSEDSIGNAL */
    input [JOB_WIDTH-1:0] job,
    /* verilator lint_on UNUSEDSIGNAL */
    input                 charged,
    input [          3:0] resource,
    input [          7:0] qm_half_iteration_cost,

    output reg                    charge_valid,
    output reg                    charge_charged,
    output reg [             3:0] charge_resource,
    output reg [             6:0] charge_handle,
    output reg [CHARGE_WIDTH-1:0] charge_amount
);

  `include "tf_defs.vh"

  localparam DESC0 = TF_JOB_DESC_LSB;
  localparam K_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_K;
  localparam E_LSB = TF_JOB_DESC_LSB + 32 * TF_DW_E;
  localparam QUEUE_ITER_LSB = TF_JOB_SET_LSB + TF_SET_ITER_LSB;
  localparam HALF_WIDTH = TF_E_WIDTH - 1;
  localparam STEPS_WIDTH = 10;
  localparam SUM_WIDTH = STEPS_WIDTH + 1;
  localparam HALVES_WIDTH = 6;
  localparam PRODUCT_WIDTH = HALVES_WIDTH + SUM_WIDTH;

  // E / 2b is an exact quotient, so E / 6 and E / 10 come from E / 2 times
  // the inverse of 3 or 5 modulo 2^19.
  localparam [HALF_WIDTH-1:0] INVERSE_ONE = 19'd1;
  localparam [HALF_WIDTH-1:0] INVERSE_THREE = 19'h2AAAB;
  localparam [HALF_WIDTH-1:0] INVERSE_FIVE = 19'h4CCCD;

  // job fields
  wire [TF_D0_OP_WIDTH-1:0] job_op = job[DESC0+TF_D0_OP_LSB+:TF_D0_OP_WIDTH];
  wire [TF_D0_MOD_WIDTH-1:0] job_modulation = job[DESC0+TF_D0_MOD_LSB+:TF_D0_MOD_WIDTH];
  wire [TF_D0_FORMAT_WIDTH-1:0] job_format = job[DESC0+TF_D0_FORMAT_LSB+:TF_D0_FORMAT_WIDTH];
  wire [TF_E_WIDTH-1:0] job_e = job[E_LSB+:TF_E_WIDTH];
  wire [3:0] job_desc_iter = job[DESC0+TF_D0_ITER_LSB+:TF_D0_ITER_WIDTH];
  wire [3:0] job_queue_iter_raw = job[QUEUE_ITER_LSB+:TF_ITER_WIDTH];
  wire [3:0] job_queue_iter = (job_queue_iter_raw == 4'd0) ? 4'd1 : job_queue_iter_raw;
  wire [HALF_WIDTH-1:0] job_e_half = job_e[TF_E_WIDTH-1:1];

  // With two segments a MAP unit retires two steps per cycle, so we charge a
  // half-iteration K / 16 (rounded down) plus qm_half_iteration_cost. A
  // sub-block of up to 128 steps is one segment at one step per cycle and is
  // charged K / 8 instead.
  wire [10:0] job_length = job[K_LSB+3+:11];
  wire job_short = (job_length <= TF_SHORT_SUBBLOCK_MAX[10:0]);
  wire [STEPS_WIDTH-1:0] job_steps = job_short ? {2'b00, job_length[7:0]} : job_length[10:1];

  // With QPP and M = K / 8 odd, each interleaved half-iteration runs at half
  // rate, so H / 2 of the H half-iterations are charged twice.
  wire job_paced = !job[DESC0+TF_D0_ILV_BIT] && job_length[0];
  wire [3:0] job_iter = (job_desc_iter != 4'd0 && job_desc_iter < job_queue_iter) ?
      job_desc_iter : job_queue_iter;
  wire [HALVES_WIDTH-1:0] job_halves = {1'b0, job_iter, 1'b0} +
      (job_paced ? {2'b00, job_iter} : {HALVES_WIDTH{1'b0}});

  // load-path estimate, a fill of 16 LLRs a cycle
  wire job_buffered = (job_format == TF_FORMAT_CIRCULAR) || (job_format == TF_FORMAT_SYMBOLS);
  wire [CHARGE_WIDTH-1:0] job_load = {{(CHARGE_WIDTH - 16) {1'b0}}, job_e[TF_E_WIDTH-1:4]} +
      {{(CHARGE_WIDTH - 1) {1'b0}}, |job_e[3:0]} + TF_LOAD_PATH_FIXED[CHARGE_WIDTH-1:0];

  // operand stage
  reg charge_valid_s1;
  reg charge_charged_s1;
  reg [3:0] charge_resource_s1;
  reg [6:0] charge_handle_s1;
  reg [TF_D0_OP_WIDTH-1:0] charge_op_s1;
  reg [SUM_WIDTH-1:0] charge_sum_s1;
  reg [HALVES_WIDTH-1:0] charge_halves_s1;
  reg [CHARGE_WIDTH-1:0] charge_encode_s1;
  reg [CHARGE_WIDTH-1:0] charge_load_s1;
  reg [HALF_WIDTH-1:0] charge_symbols_s1;
  reg [HALF_WIDTH-1:0] charge_inverse_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_valid_s1 <= 1'b0;
      charge_charged_s1 <= 1'b0;
      charge_resource_s1 <= 4'd0;
      charge_handle_s1 <= 7'd0;
      charge_op_s1 <= TF_OP_DECODE;
      charge_sum_s1 <= {SUM_WIDTH{1'b0}};
      charge_halves_s1 <= {HALVES_WIDTH{1'b0}};
      charge_encode_s1 <= {CHARGE_WIDTH{1'b0}};
      charge_load_s1 <= {CHARGE_WIDTH{1'b0}};
      charge_symbols_s1 <= {HALF_WIDTH{1'b0}};
      charge_inverse_s1 <= INVERSE_ONE;
    end else begin
      charge_valid_s1 <= start;
      if (start) begin
        charge_charged_s1 <= charged;
        charge_resource_s1 <= resource;
        charge_handle_s1 <= job[TF_JOB_HANDLE_LSB+:TF_JOB_HANDLE_WIDTH];
        charge_op_s1 <= job_op;
        charge_sum_s1 <= {1'b0, job_steps} + {3'd0, qm_half_iteration_cost};
        charge_halves_s1 <= job_halves;
        charge_encode_s1 <= {{(CHARGE_WIDTH - 11) {1'b0}}, job_length} +
            {{(CHARGE_WIDTH - 17) {1'b0}}, job_e[TF_E_WIDTH-1:3]} +
            {{(CHARGE_WIDTH - 1) {1'b0}}, |job_e[2:0]};
        charge_load_s1 <= job_buffered ? job_load : {CHARGE_WIDTH{1'b0}};
        case (job_modulation)
          3'd1: begin
            charge_symbols_s1 <= {1'b0, job_e_half[HALF_WIDTH-1:1]};
            charge_inverse_s1 <= INVERSE_ONE;
          end
          3'd2: begin
            charge_symbols_s1 <= job_e_half;
            charge_inverse_s1 <= INVERSE_THREE;
          end
          3'd3: begin
            charge_symbols_s1 <= {2'b00, job_e_half[HALF_WIDTH-1:2]};
            charge_inverse_s1 <= INVERSE_ONE;
          end
          3'd4: begin
            charge_symbols_s1 <= job_e_half;
            charge_inverse_s1 <= INVERSE_FIVE;
          end
          default: begin
            charge_symbols_s1 <= job_e_half;
            charge_inverse_s1 <= INVERSE_ONE;
          end
        endcase
      end
    end
  end

  // product stage
  wire [PRODUCT_WIDTH-1:0] charge_decode_product = charge_halves_s1 * charge_sum_s1;
  wire [CHARGE_WIDTH-1:0] charge_engine = {
    {(CHARGE_WIDTH - PRODUCT_WIDTH) {1'b0}}, charge_decode_product
  };
  wire [HALF_WIDTH-1:0] charge_symbol_product = charge_symbols_s1 * charge_inverse_s1;
  reg [CHARGE_WIDTH-1:0] charge_amount_next;

  always @(*) begin
    case (charge_op_s1)
      TF_OP_ENCODE: charge_amount_next = charge_encode_s1;
      TF_OP_DEMAP: charge_amount_next = charge_symbol_product[CHARGE_WIDTH-1:0];
      default:
      charge_amount_next = (charge_load_s1 > charge_engine) ? charge_load_s1 : charge_engine;
    endcase
  end

  // charge registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_valid <= 1'b0;
      charge_charged <= 1'b0;
      charge_resource <= 4'd0;
      charge_handle <= 7'd0;
      charge_amount <= {CHARGE_WIDTH{1'b0}};
    end else begin
      charge_valid <= charge_valid_s1;
      if (charge_valid_s1) begin
        charge_charged  <= charge_charged_s1;
        charge_resource <= charge_resource_s1;
        charge_handle   <= charge_handle_s1;
        charge_amount   <= charge_amount_next;
      end
    end
  end

endmodule
