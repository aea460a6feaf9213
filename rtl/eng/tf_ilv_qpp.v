// QPP positions of sub-block 0, pi(t) for t < M, as {bank, address} in a table
// that the read path looks up by step. The recursion runs in the mixed radix
// (bank, address) with M as the address base, so a step is an address add with
// one conditional subtract and a 3-bit bank add. Unit j finds pi(jM + t) at the
// same address, in bank pi(t) div M plus an offset that depends only on j and
// the parity of t. The pair permutes 0 ... K-1 exactly when the addresses of
// sub-block 0 never repeat and the eight offsets are distinct for both
// parities, which we check while the table is written.
module tf_ilv_qpp (
    input         clk,
    input         rst_n,
    input         qpp_request,
    input  [13:0] qpp_k,
    input  [13:0] qpp_f1,
    input  [13:0] qpp_f2,
    input  [10:0] qpp_length,
    output        qpp_ready,
    output        qpp_permutes,
    input         qpp_read_enable,
    input  [10:0] qpp_read_step,
    output [ 2:0] qpp_read_bank,
    output [10:0] qpp_read_address,
    output [23:0] qpp_offset_even,
    output [23:0] qpp_offset_odd
);

  `include "tf_defs.vh"

  // position fields
  localparam BANK_WIDTH = TF_POSITION_WIDTH - TF_SUBBLOCK_ADDR_WIDTH;
  localparam ADDR_WIDTH = TF_SUBBLOCK_ADDR_WIDTH;
  localparam VALUE_WIDTH = TF_K_WIDTH + 1;
  localparam STATE_WIDTH = 3;
  localparam [STATE_WIDTH-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_WIDTH-1:0] STATE_REDUCE = 3'd1;
  localparam [STATE_WIDTH-1:0] STATE_SPLIT = 3'd2;
  localparam [STATE_WIDTH-1:0] STATE_RUN = 3'd3;
  localparam [STATE_WIDTH-1:0] STATE_DONE = 3'd4;
  localparam [1:0] SPLIT_LAST = 2'd2;

  reg     [            STATE_WIDTH-1:0] qpp_state;
  reg     [             TF_K_WIDTH-1:0] qpp_k_q;
  reg     [             TF_K_WIDTH-1:0] qpp_f1_q;
  reg     [             TF_K_WIDTH-1:0] qpp_f2_q;
  reg     [             ADDR_WIDTH-1:0] qpp_length_q;
  reg     [                        1:0] qpp_split_count;
  reg     [            VALUE_WIDTH-1:0] qpp_divisor;
  reg     [            VALUE_WIDTH-1:0] qpp_gap_value;
  reg     [            VALUE_WIDTH-1:0] qpp_step_value;
  reg     [             BANK_WIDTH-1:0] qpp_gap_bank;
  reg     [             BANK_WIDTH-1:0] qpp_step_bank;
  reg     [             ADDR_WIDTH-1:0] qpp_gap_address;
  reg     [             ADDR_WIDTH-1:0] qpp_step_address;
  reg     [             BANK_WIDTH-1:0] qpp_bank;
  reg     [             ADDR_WIDTH-1:0] qpp_address;
  reg     [             ADDR_WIDTH-1:0] qpp_step;
  reg                                   qpp_repeat;
  reg     [        TF_SUBBLOCK_MAX-1:0] qpp_address_seen;
  reg     [           TF_MAP_UNITS-1:0] qpp_even_seen;
  reg     [           TF_MAP_UNITS-1:0] qpp_odd_seen;
  reg     [TF_MAP_UNITS*BANK_WIDTH-1:0] qpp_offset_even_q;
  reg     [TF_MAP_UNITS*BANK_WIDTH-1:0] qpp_offset_odd_q;
  integer                               index;

  wire                                  qpp_same;
  wire                                  qpp_start;
  wire    [            VALUE_WIDTH-1:0] qpp_k_value;
  wire    [            VALUE_WIDTH-1:0] qpp_gap_sum;
  wire    [            VALUE_WIDTH-1:0] qpp_step_sum;
  wire    [               ADDR_WIDTH:0] qpp_address_sum;
  wire                                  qpp_address_wrap;
  wire    [               ADDR_WIDTH:0] qpp_gap_address_sum;
  wire                                  qpp_gap_address_wrap;
  wire    [               ADDR_WIDTH:0] qpp_length_value;
  wire                                  qpp_last_step;
  wire    [TF_MAP_UNITS*BANK_WIDTH-1:0] qpp_offset_even_next;
  wire    [TF_MAP_UNITS*BANK_WIDTH-1:0] qpp_offset_odd_next;
  wire    [             BANK_WIDTH-1:0] qpp_f2_m;
  wire    [      TF_POSITION_WIDTH-1:0] qpp_ram_read;

  // requests for the pair already built or being built are dropped
  assign qpp_same = (qpp_state != STATE_IDLE) && (qpp_k_q == qpp_k) && (qpp_f1_q == qpp_f1) &&
      (qpp_f2_q == qpp_f2);
  assign qpp_start = qpp_request && !qpp_same;

  assign qpp_ready = (qpp_state == STATE_DONE);
  assign qpp_permutes = !qpp_repeat && (&qpp_even_seen) && (&qpp_odd_seen);

  // gap and step modulo K
  assign qpp_k_value = {1'b0, qpp_k_q};
  assign qpp_gap_sum = {1'b0, qpp_f1_q} + {1'b0, qpp_f2_q};
  assign qpp_step_sum = {qpp_f2_q, 1'b0};

  // unit offsets, (f1 j + f2 M j^2) mod 8, plus 4 for odd steps of odd units
  assign qpp_f2_m = qpp_f2_q[BANK_WIDTH-1:0] * qpp_length_q[BANK_WIDTH-1:0];

  genvar unit;
  generate
    for (unit = 0; unit < TF_MAP_UNITS; unit = unit + 1) begin : g_offset
      localparam [BANK_WIDTH-1:0] UNIT_INDEX = unit;
      localparam integer SQUARE = (unit * unit) % 8;
      localparam [BANK_WIDTH-1:0] UNIT_SQUARE = SQUARE[BANK_WIDTH-1:0];
      localparam [BANK_WIDTH-1:0] ODD_UNIT = {unit % 2 == 1, 2'b00};
      wire [BANK_WIDTH-1:0] offset_even;

      assign offset_even = qpp_f1_q[BANK_WIDTH-1:0] * UNIT_INDEX + qpp_f2_m * UNIT_SQUARE;
      assign qpp_offset_even_next[unit*BANK_WIDTH+:BANK_WIDTH] = offset_even;
      assign qpp_offset_odd_next[unit*BANK_WIDTH+:BANK_WIDTH] = offset_even +
          (ODD_UNIT & {BANK_WIDTH{qpp_f2_q[1]}});
    end
  endgenerate

  assign qpp_offset_even = qpp_offset_even_q;
  assign qpp_offset_odd = qpp_offset_odd_q;

  // recursion step
  assign qpp_length_value = {1'b0, qpp_length_q};
  assign qpp_address_sum = {1'b0, qpp_address} + {1'b0, qpp_gap_address};
  assign qpp_address_wrap = (qpp_address_sum >= qpp_length_value);
  assign qpp_gap_address_sum = {1'b0, qpp_gap_address} + {1'b0, qpp_step_address};
  assign qpp_gap_address_wrap = (qpp_gap_address_sum >= qpp_length_value);
  assign qpp_last_step = (qpp_step == qpp_length_q - {{(ADDR_WIDTH - 1) {1'b0}}, 1'b1});

  // sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qpp_state       <= STATE_IDLE;
      qpp_k_q         <= {TF_K_WIDTH{1'b0}};
      qpp_f1_q        <= {TF_K_WIDTH{1'b0}};
      qpp_f2_q        <= {TF_K_WIDTH{1'b0}};
      qpp_length_q    <= {ADDR_WIDTH{1'b0}};
      qpp_split_count <= 2'd0;
      qpp_step        <= {ADDR_WIDTH{1'b0}};
      qpp_repeat      <= 1'b0;
    end else if (qpp_start) begin
      qpp_state    <= STATE_REDUCE;
      qpp_k_q      <= qpp_k;
      qpp_f1_q     <= qpp_f1;
      qpp_f2_q     <= qpp_f2;
      qpp_length_q <= qpp_length;
      qpp_repeat   <= 1'b0;
    end else begin
      case (qpp_state)
        STATE_REDUCE: begin
          qpp_state       <= STATE_SPLIT;
          qpp_split_count <= 2'd0;
        end
        STATE_SPLIT: begin
          qpp_split_count <= qpp_split_count + 2'd1;
          if (qpp_split_count == SPLIT_LAST) begin
            qpp_state <= STATE_RUN;
            qpp_step  <= {ADDR_WIDTH{1'b0}};
          end
        end
        STATE_RUN: begin
          qpp_step <= qpp_step + {{(ADDR_WIDTH - 1) {1'b0}}, 1'b1};
          if (qpp_address_seen[qpp_address]) begin
            qpp_repeat <= 1'b1;
          end
          if (qpp_last_step) begin
            qpp_state <= STATE_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  // gap and step as (bank, address)
  always @(posedge clk) begin
    case (qpp_state)
      STATE_REDUCE: begin
        qpp_gap_value <= (qpp_gap_sum >= qpp_k_value) ? qpp_gap_sum - qpp_k_value : qpp_gap_sum;
        qpp_step_value <= (qpp_step_sum >= qpp_k_value) ? qpp_step_sum - qpp_k_value : qpp_step_sum;
        qpp_divisor <= {{(VALUE_WIDTH - ADDR_WIDTH - 2) {1'b0}}, qpp_length_q, 2'b00};
        qpp_offset_even_q <= qpp_offset_even_next;
        qpp_offset_odd_q <= qpp_offset_odd_next;
        qpp_address_seen <= {TF_SUBBLOCK_MAX{1'b0}};
        for (index = 0; index < TF_MAP_UNITS; index = index + 1) begin
          qpp_even_seen[index] <= 1'b0;
          qpp_odd_seen[index]  <= 1'b0;
        end
      end
      STATE_SPLIT: begin
        qpp_divisor <= qpp_divisor >> 1;
        if (qpp_gap_value >= qpp_divisor) begin
          qpp_gap_value <= qpp_gap_value - qpp_divisor;
        end
        if (qpp_step_value >= qpp_divisor) begin
          qpp_step_value <= qpp_step_value - qpp_divisor;
        end
        qpp_gap_bank <= {qpp_gap_bank[BANK_WIDTH-2:0], qpp_gap_value >= qpp_divisor};
        qpp_step_bank <= {qpp_step_bank[BANK_WIDTH-2:0], qpp_step_value >= qpp_divisor};
        qpp_bank <= {BANK_WIDTH{1'b0}};
        qpp_address <= {ADDR_WIDTH{1'b0}};
        for (index = 0; index < TF_MAP_UNITS; index = index + 1) begin
          qpp_even_seen[qpp_offset_even_q[index*BANK_WIDTH+:BANK_WIDTH]] <= 1'b1;
          qpp_odd_seen[qpp_offset_odd_q[index*BANK_WIDTH+:BANK_WIDTH]]   <= 1'b1;
        end
      end
      STATE_RUN: begin
        qpp_address_seen[qpp_address] <= 1'b1;
        qpp_address <= qpp_address_wrap ? qpp_address_sum[ADDR_WIDTH-1:0] -
            qpp_length_q : qpp_address_sum[ADDR_WIDTH-1:0];
        qpp_bank <= qpp_bank + qpp_gap_bank + {{(BANK_WIDTH - 1) {1'b0}}, qpp_address_wrap};
        qpp_gap_address <= qpp_gap_address_wrap ? qpp_gap_address_sum[ADDR_WIDTH-1:0] -
            qpp_length_q : qpp_gap_address_sum[ADDR_WIDTH-1:0];
        qpp_gap_bank <= qpp_gap_bank + qpp_step_bank +
            {{(BANK_WIDTH - 1) {1'b0}}, qpp_gap_address_wrap};
      end
      default: ;
    endcase
    if (qpp_state == STATE_SPLIT && qpp_split_count == SPLIT_LAST) begin
      qpp_gap_address  <= (qpp_gap_value >= qpp_divisor) ?
          qpp_gap_value[ADDR_WIDTH-1:0] - qpp_divisor[ADDR_WIDTH-1:0] :
          qpp_gap_value[ADDR_WIDTH-1:0];
      qpp_step_address <= (qpp_step_value >= qpp_divisor) ?
          qpp_step_value[ADDR_WIDTH-1:0] - qpp_divisor[ADDR_WIDTH-1:0] :
          qpp_step_value[ADDR_WIDTH-1:0];
    end
  end

  // positions of sub-block 0
  tf_ram_1rw #(
      .WIDTH     (TF_POSITION_WIDTH),
      .DEPTH     (TF_SUBBLOCK_MAX),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_position_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      ((qpp_state == STATE_RUN) || qpp_read_enable),
      .write_enable(qpp_state == STATE_RUN),
      .address     ((qpp_state == STATE_RUN) ? qpp_step : qpp_read_step),
      .write_data  ({qpp_bank, qpp_address}),
      .read_data   (qpp_ram_read)
  );

  assign qpp_read_bank    = qpp_ram_read[TF_POSITION_WIDTH-1:ADDR_WIDTH];
  assign qpp_read_address = qpp_ram_read[ADDR_WIDTH-1:0];

endmodule
