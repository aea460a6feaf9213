// QPP positions of sub-block 0, pi(t) for t < M, as {bank, address}, built two
// steps per cycle by one recursion over the even steps and one over the odd
// steps, and kept in one table per step parity so that the read path gets t
// and t + 1 in one cycle. Positions are in the mixed radix (bank, address)
// with M as the address base, so a step is an address add with one
// conditional subtract and a 3-bit bank add. Unit j finds pi(jM + t) at the
// same address, in bank pi(t) div M plus an offset that depends only on j and
// the parity of t. The pair permutes 0 ... K-1 exactly when the addresses of
// sub-block 0 never repeat and the eight offsets are distinct for both
// parities, which we check while the tables are written.
module tf_ilv_qpp (
    input         clk,
    input         rst_n,
    input         qpp_request,
    input  [13:0] qpp_k,
    input  [13:0] qpp_f1,
    input  [13:0] qpp_f2,
    input  [10:0] qpp_length,
    output        qpp_ready,
    output        qpp_built,
    output        qpp_permutes,
    input         qpp_read_enable,
    input         qpp_read_pair,
    input  [10:0] qpp_read_step,
    output [27:0] qpp_read_position,
    output [23:0] qpp_offset_even,
    output [23:0] qpp_offset_odd
);

  `include "tf_defs.vh"

  // position fields
  localparam BANK_WIDTH = TF_POSITION_WIDTH - TF_SUBBLOCK_ADDR_WIDTH;
  localparam ADDR_WIDTH = TF_SUBBLOCK_ADDR_WIDTH;
  localparam POSITION_WIDTH = TF_POSITION_WIDTH;
  localparam HALF_DEPTH = (TF_SUBBLOCK_MAX + 1) / 2;
  localparam HALF_ADDR_WIDTH = ADDR_WIDTH - 1;
  localparam VALUE_WIDTH = TF_K_WIDTH + 1;
  localparam STATE_WIDTH = 3;
  localparam [STATE_WIDTH-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_WIDTH-1:0] STATE_REDUCE = 3'd1;
  localparam [STATE_WIDTH-1:0] STATE_SPLIT = 3'd2;
  localparam [STATE_WIDTH-1:0] STATE_PREPARE = 3'd3;
  localparam [STATE_WIDTH-1:0] STATE_RUN = 3'd4;
  localparam [STATE_WIDTH-1:0] STATE_DONE = 3'd5;
  localparam [1:0] COUNT_LAST = 2'd2;
  localparam [HALF_ADDR_WIDTH-1:0] HALF_ONE = 1;

  reg     [            STATE_WIDTH-1:0] qpp_state;
  reg     [             TF_K_WIDTH-1:0] qpp_k_q;
  reg     [             TF_K_WIDTH-1:0] qpp_f1_q;
  reg     [             TF_K_WIDTH-1:0] qpp_f2_q;
  reg     [             ADDR_WIDTH-1:0] qpp_length_q;
  reg     [                        1:0] qpp_count;
  reg     [            VALUE_WIDTH-1:0] qpp_divisor;
  reg     [            VALUE_WIDTH-1:0] qpp_gap_value;
  reg     [            VALUE_WIDTH-1:0] qpp_step_value;
  reg     [             BANK_WIDTH-2:0] qpp_gap_bank;
  reg     [             BANK_WIDTH-2:0] qpp_step_bank;
  reg     [         POSITION_WIDTH-1:0] qpp_gap;
  reg     [         POSITION_WIDTH-1:0] qpp_step;
  reg     [         POSITION_WIDTH-1:0] qpp_twice_gap;
  reg     [         POSITION_WIDTH-1:0] qpp_twice_step;
  reg     [         POSITION_WIDTH-1:0] qpp_run_step;
  reg     [         POSITION_WIDTH-1:0] qpp_even_gap;
  reg     [         POSITION_WIDTH-1:0] qpp_odd_gap;
  reg     [         POSITION_WIDTH-1:0] qpp_even_position;
  reg     [         POSITION_WIDTH-1:0] qpp_odd_position;
  reg     [        HALF_ADDR_WIDTH-1:0] qpp_index;
  reg                                   qpp_repeat;
  reg     [        TF_SUBBLOCK_MAX-1:0] qpp_address_seen;
  reg     [           TF_MAP_UNITS-1:0] qpp_even_seen;
  reg     [           TF_MAP_UNITS-1:0] qpp_odd_seen;
  reg     [TF_MAP_UNITS*BANK_WIDTH-1:0] qpp_offset_even_q;
  reg     [TF_MAP_UNITS*BANK_WIDTH-1:0] qpp_offset_odd_q;
  reg                                   qpp_read_swap;
  integer                               index;

  wire                                  qpp_same;
  wire                                  qpp_start;
  wire    [            VALUE_WIDTH-1:0] qpp_k_value;
  wire    [            VALUE_WIDTH-1:0] qpp_gap_sum;
  wire    [            VALUE_WIDTH-1:0] qpp_step_sum;
  wire    [        HALF_ADDR_WIDTH-1:0] qpp_index_last;
  wire                                  qpp_last_index;
  wire                                  qpp_odd_write;
  wire    [             ADDR_WIDTH-1:0] qpp_even_address;
  wire    [             ADDR_WIDTH-1:0] qpp_odd_address;
  wire    [TF_MAP_UNITS*BANK_WIDTH-1:0] qpp_offset_even_next;
  wire    [TF_MAP_UNITS*BANK_WIDTH-1:0] qpp_offset_odd_next;
  wire    [             BANK_WIDTH-1:0] qpp_f2_m;
  wire    [         POSITION_WIDTH-1:0] qpp_even_read;
  wire    [         POSITION_WIDTH-1:0] qpp_odd_read;
  wire                                  qpp_run;
  wire    [        HALF_ADDR_WIDTH-1:0] read_even_index;
  wire                                  read_even;
  wire                                  read_odd;

  // sum of two positions below K, in the mixed radix
  function [POSITION_WIDTH-1:0] radix_add;
    input [POSITION_WIDTH-1:0] left;
    input [POSITION_WIDTH-1:0] right;
    input [ADDR_WIDTH-1:0] length;
    reg [ADDR_WIDTH:0] sum;
    reg wrap;
    begin
      sum = {1'b0, left[ADDR_WIDTH-1:0]} + {1'b0, right[ADDR_WIDTH-1:0]};
      wrap = (sum >= {1'b0, length});
      radix_add[ADDR_WIDTH-1:0] = wrap ? sum[ADDR_WIDTH-1:0] - length : sum[ADDR_WIDTH-1:0];
      radix_add[POSITION_WIDTH-1:ADDR_WIDTH] = left[POSITION_WIDTH-1:ADDR_WIDTH] +
          right[POSITION_WIDTH-1:ADDR_WIDTH] + {{(BANK_WIDTH - 1) {1'b0}}, wrap};
    end
  endfunction

  // requests for the pair already built or being built are dropped
  assign qpp_same = (qpp_state != STATE_IDLE) && (qpp_k_q == qpp_k) && (qpp_f1_q == qpp_f1) &&
      (qpp_f2_q == qpp_f2);
  assign qpp_start = qpp_request && !qpp_same;

  assign qpp_ready = (qpp_state == STATE_DONE);
  assign qpp_permutes = !qpp_repeat && (&qpp_even_seen) && (&qpp_odd_seen);

  // the tables of the pair at the inputs are complete
  assign qpp_built = qpp_ready && qpp_same;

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

  // The even table holds steps 0, 2 ... and the odd one steps 1, 3 ..., so
  // index i writes steps 2i and 2i + 1. An odd M leaves the last odd entry
  // out.
  assign qpp_run = (qpp_state == STATE_RUN);
  assign qpp_index_last = qpp_length_q[ADDR_WIDTH-1:1] -
      {{(HALF_ADDR_WIDTH - 1) {1'b0}}, !qpp_length_q[0]};
  assign qpp_last_index = (qpp_index == qpp_index_last);
  assign qpp_odd_write = !(qpp_last_index && qpp_length_q[0]);
  assign qpp_even_address = qpp_even_position[ADDR_WIDTH-1:0];
  assign qpp_odd_address = qpp_odd_position[ADDR_WIDTH-1:0];

  // sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qpp_state    <= STATE_IDLE;
      qpp_k_q      <= {TF_K_WIDTH{1'b0}};
      qpp_f1_q     <= {TF_K_WIDTH{1'b0}};
      qpp_f2_q     <= {TF_K_WIDTH{1'b0}};
      qpp_length_q <= {ADDR_WIDTH{1'b0}};
      qpp_count    <= 2'd0;
      qpp_index    <= {HALF_ADDR_WIDTH{1'b0}};
      qpp_repeat   <= 1'b0;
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
          qpp_state <= STATE_SPLIT;
          qpp_count <= 2'd0;
        end
        STATE_SPLIT: begin
          qpp_count <= qpp_count + 2'd1;
          if (qpp_count == COUNT_LAST) begin
            qpp_state <= STATE_PREPARE;
            qpp_count <= 2'd0;
          end
        end
        STATE_PREPARE: begin
          qpp_count <= qpp_count + 2'd1;
          if (qpp_count == COUNT_LAST) begin
            qpp_state <= STATE_RUN;
            qpp_index <= {HALF_ADDR_WIDTH{1'b0}};
          end
        end
        STATE_RUN: begin
          qpp_index <= qpp_index + HALF_ONE;
          if (qpp_address_seen[qpp_even_address] ||
              (qpp_odd_write && (qpp_address_seen[qpp_odd_address] ||
                                 (qpp_odd_address == qpp_even_address)))) begin
            qpp_repeat <= 1'b1;
          end
          if (qpp_last_index) begin
            qpp_state <= STATE_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  // gap and step as (bank, address), then the increments of both recursions
  // pi(t + 2) = pi(t) + h(t) with h(0) = 2 (f1 + f2) + 2 f2, h(1) = h(0) + 4 f2
  // and h(t + 2) = h(t) + 8 f2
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
        qpp_gap_bank  <= {qpp_gap_bank[0], qpp_gap_value >= qpp_divisor};
        qpp_step_bank <= {qpp_step_bank[0], qpp_step_value >= qpp_divisor};
        for (index = 0; index < TF_MAP_UNITS; index = index + 1) begin
          qpp_even_seen[qpp_offset_even_q[index*BANK_WIDTH+:BANK_WIDTH]] <= 1'b1;
          qpp_odd_seen[qpp_offset_odd_q[index*BANK_WIDTH+:BANK_WIDTH]]   <= 1'b1;
        end
      end
      STATE_PREPARE: begin
        case (qpp_count)
          2'd0: begin
            qpp_twice_gap  <= radix_add(qpp_gap, qpp_gap, qpp_length_q);
            qpp_twice_step <= radix_add(qpp_step, qpp_step, qpp_length_q);
          end
          2'd1: begin
            qpp_even_gap <= radix_add(qpp_twice_gap, qpp_step, qpp_length_q);
            qpp_run_step <= radix_add(qpp_twice_step, qpp_twice_step, qpp_length_q);
          end
          default: begin
            qpp_odd_gap       <= radix_add(qpp_even_gap, qpp_twice_step, qpp_length_q);
            qpp_even_position <= {POSITION_WIDTH{1'b0}};
            qpp_odd_position  <= qpp_gap;
          end
        endcase
      end
      STATE_RUN: begin
        qpp_address_seen[qpp_even_address] <= 1'b1;
        if (qpp_odd_write) begin
          qpp_address_seen[qpp_odd_address] <= 1'b1;
        end
        qpp_even_position <= radix_add(qpp_even_position, qpp_even_gap, qpp_length_q);
        qpp_odd_position <= radix_add(qpp_odd_position, qpp_odd_gap, qpp_length_q);
        qpp_even_gap <= radix_add(qpp_even_gap, qpp_run_step, qpp_length_q);
        qpp_odd_gap <= radix_add(qpp_odd_gap, qpp_run_step, qpp_length_q);
      end
      default: ;
    endcase
    if (qpp_state == STATE_SPLIT && qpp_count == COUNT_LAST) begin
      qpp_gap <= {
        qpp_gap_bank,
        qpp_gap_value >= qpp_divisor,
        (qpp_gap_value >= qpp_divisor) ?
            qpp_gap_value[ADDR_WIDTH-1:0] - qpp_divisor[ADDR_WIDTH-1:0] :
            qpp_gap_value[ADDR_WIDTH-1:0]
      };
      qpp_step <= {
        qpp_step_bank,
        qpp_step_value >= qpp_divisor,
        (qpp_step_value >= qpp_divisor) ?
            qpp_step_value[ADDR_WIDTH-1:0] - qpp_divisor[ADDR_WIDTH-1:0] :
            qpp_step_value[ADDR_WIDTH-1:0]
      };
    end
  end

  // Steps t and t + 1 sit at index (t + 1) / 2 of the even table and t / 2 of
  // the odd table, whatever the parity of t.
  assign read_even_index = qpp_read_step[ADDR_WIDTH-1:1] +
      {{(HALF_ADDR_WIDTH - 1) {1'b0}}, qpp_read_step[0]};
  assign read_even = qpp_read_enable && (!qpp_read_step[0] || qpp_read_pair);
  assign read_odd = qpp_read_enable && (qpp_read_step[0] || qpp_read_pair);

  // positions of sub-block 0 by step parity
  tf_ram_1rw #(
      .WIDTH     (POSITION_WIDTH),
      .DEPTH     (HALF_DEPTH),
      .ADDR_WIDTH(HALF_ADDR_WIDTH)
  ) u_even_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (qpp_run || read_even),
      .write_enable(qpp_run),
      .address     (qpp_run ? qpp_index : read_even_index),
      .write_data  (qpp_even_position),
      .read_data   (qpp_even_read)
  );

  tf_ram_1rw #(
      .WIDTH     (POSITION_WIDTH),
      .DEPTH     (HALF_DEPTH),
      .ADDR_WIDTH(HALF_ADDR_WIDTH)
  ) u_odd_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      ((qpp_run && qpp_odd_write) || read_odd),
      .write_enable(qpp_run),
      .address     (qpp_run ? qpp_index : qpp_read_step[ADDR_WIDTH-1:1]),
      .write_data  (qpp_odd_position),
      .read_data   (qpp_odd_read)
  );

  always @(posedge clk) begin
    if (qpp_read_enable) begin
      qpp_read_swap <= qpp_read_step[0];
    end
  end

  // lane 0 is step t
  assign qpp_read_position = qpp_read_swap ? {qpp_even_read, qpp_odd_read} :
      {qpp_odd_read, qpp_even_read};

endmodule
