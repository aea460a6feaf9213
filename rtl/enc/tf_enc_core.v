// Encode datapath running both encoders eight bits a cycle. The input is
// written in natural order for encoder 1 and, shifted to matrix words, into
// eight lane copies, so encoder 2 gathers an interleaved group with one read
// per lane. The parity streams are shifted to matrix words for the rate
// matcher, and table entries come straight from the DMA beats.
module tf_enc_core (
    input clk,
    input rst_n,

    // job
    input        core_start,
    input        core_code,
    input        core_table_mode,
    input [13:0] core_k,
    input [13:0] core_filler,
    input [13:0] core_f1,
    input [13:0] core_f2,
    input [ 1:0] core_shift_select,
    input        core_stop,

    // input beats, then the table beats
    input          core_input_valid,
    input  [255:0] core_input_data,
    input          core_input_done,
    input          core_table_valid,
    input  [255:0] core_table_data,
    output         core_table_take,

    // results
    output reg       core_encode_done,
    output reg [3:0] core_tail_d0,
    output reg [3:0] core_tail_d1,
    output reg [3:0] core_tail_d2,
    input            core_table_verify,
    output           core_table_fault,
    output           core_table_verified,

    // rate matcher reads
    input          match_read,
    input  [  5:0] match_d0_address0,
    input  [  5:0] match_d0_address1,
    input  [  5:0] match_parity_address,
    output [255:0] match_d0_data0,
    output [255:0] match_d0_data1,
    output [255:0] match_d1_data,
    output [255:0] match_d2_data
);

  `include "tf_defs.vh"

  localparam LANES = 8;
  localparam WIDTH = TF_AXI_DATA_WIDTH;
  localparam NATURAL_DEPTH = TF_K_MAX / WIDTH;
  localparam MATRIX_DEPTH = 36;
  localparam ADDR_WIDTH = 6;
  localparam GROUP_WIDTH = 11;
  localparam SETTLE_CYCLES = 3;

  // job state
  reg                         code_q;
  reg                         table_mode_q;
  reg  [      TF_K_WIDTH-1:0] filler_q;
  reg  [                 1:0] shift_select_q;
  reg  [     GROUP_WIDTH-1:0] last_group;
  reg  [      ADDR_WIDTH-1:0] input_address;
  reg  [   SETTLE_CYCLES-1:0] input_settle;
  reg                         input_written;
  reg                         encode_started;

  // encoder 1 pipeline
  reg                         enc1_active;
  reg  [     GROUP_WIDTH-1:0] enc1_group;
  reg                         enc1_valid_s1;
  reg  [     GROUP_WIDTH-1:0] enc1_group_s1;
  reg                         enc1_valid_s2;
  reg  [     GROUP_WIDTH-1:0] enc1_group_s2;
  reg  [                 7:0] enc1_bits_s2;
  reg  [                 3:0] enc1_state;
  reg  [           WIDTH-1:0] enc1_word;
  reg                         enc1_flush;
  reg  [   SETTLE_CYCLES-1:0] enc1_settle;
  reg                         enc1_done;

  // encoder 2 pipeline
  reg                         enc2_active;
  reg  [     GROUP_WIDTH-1:0] enc2_group;
  reg                         table_half;
  reg                         enc2_valid_s1;
  reg  [     GROUP_WIDTH-1:0] enc2_group_s1;
  reg  [LANES*TF_K_WIDTH-1:0] enc2_position_s1;
  reg                         enc2_valid_s2;
  reg  [     GROUP_WIDTH-1:0] enc2_group_s2;
  reg  [         LANES*8-1:0] enc2_bit_index_s2;
  reg  [           LANES-1:0] enc2_filler_s2;
  reg                         enc2_valid_s3;
  reg  [     GROUP_WIDTH-1:0] enc2_group_s3;
  reg  [           LANES-1:0] enc2_bits_s3;
  reg  [                 3:0] enc2_state;
  reg  [           WIDTH-1:0] enc2_word;
  reg                         enc2_flush;
  reg  [   SETTLE_CYCLES-1:0] enc2_settle;
  reg                         enc2_done;

  wire                        qpp_ready;
  wire [LANES*TF_K_WIDTH-1:0] qpp_positions;
  wire [        LANES*16-1:0] table_entries;
  wire                        table_ready;
  wire                        enc2_source_valid;
  wire                        enc2_advance;
  wire [LANES*TF_K_WIDTH-1:0] enc2_source_position;
  wire                        enc2_last;
  wire                        enc1_last;
  wire [           WIDTH-1:0] natural_data;
  wire [     LANES*WIDTH-1:0] lane_data;
  wire [           LANES-1:0] lane_read;
  wire [LANES*ADDR_WIDTH-1:0] lane_address;
  wire [                 7:0] enc1_byte;
  wire [                 7:0] enc1_filler_mask;
  wire [      TF_K_WIDTH-1:0] enc1_first_bit;
  wire [                 7:0] enc1_parity;
  wire [                 3:0] enc1_next_state;
  wire [                 3:0] enc1_tail_systematic;
  wire [                 3:0] enc1_tail_parity;
  wire [                 7:0] enc2_parity;
  wire [                 3:0] enc2_next_state;
  // encoder 2 sends no systematic tail bit in its fourth step
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 3:0] enc2_tail_systematic;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                 3:0] enc2_tail_parity;
  wire [           WIDTH-1:0] enc1_word_next;
  wire [           WIDTH-1:0] enc2_word_next;
  wire                        enc1_push;
  wire                        enc2_push;
  wire                        lane_write;
  wire [      ADDR_WIDTH-1:0] lane_write_address;
  wire [           WIDTH-1:0] lane_write_data;
  wire                        d1_write;
  wire [      ADDR_WIDTH-1:0] d1_write_address;
  wire [           WIDTH-1:0] d1_write_data;
  wire                        d2_write;
  wire [      ADDR_WIDTH-1:0] d2_write_address;
  wire [           WIDTH-1:0] d2_write_data;
  // K / 8 is at most 1,120 and fits the group counters
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      TF_K_WIDTH-1:0] group_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign group_count = core_k >> 3;
  assign enc1_last   = (enc1_group_s2 == last_group);
  assign enc2_last   = (enc2_group == last_group);

  // job setup
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q         <= TF_CODE_LTE;
      table_mode_q   <= TF_ILV_QPP;
      filler_q       <= {TF_K_WIDTH{1'b0}};
      shift_select_q <= 2'd0;
      last_group     <= {GROUP_WIDTH{1'b0}};
      input_address  <= {ADDR_WIDTH{1'b0}};
      input_settle   <= {SETTLE_CYCLES{1'b0}};
      input_written  <= 1'b0;
      encode_started <= 1'b0;
    end else begin
      input_settle <= {input_settle[SETTLE_CYCLES-2:0], core_input_done};
      if (core_start) begin
        code_q         <= core_code;
        table_mode_q   <= core_table_mode;
        filler_q       <= core_filler;
        shift_select_q <= core_shift_select;
        last_group     <= group_count[GROUP_WIDTH-1:0] - 1'b1;
        input_address  <= {ADDR_WIDTH{1'b0}};
        input_written  <= 1'b0;
        encode_started <= 1'b0;
      end else begin
        if (core_input_valid) begin
          input_address <= input_address + 1'b1;
        end
        if (input_settle[SETTLE_CYCLES-1]) begin
          input_written <= 1'b1;
        end
        if (input_written && !encode_started && (table_mode_q || qpp_ready) && !core_stop) begin
          encode_started <= 1'b1;
        end
      end
    end
  end

  // natural copy for encoder 1
  tf_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (NATURAL_DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_natural_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (core_input_valid),
      .write_address(input_address),
      .write_data   (core_input_data),
      .read_enable  (enc1_active),
      .read_address (enc1_group[GROUP_WIDTH-1:5]),
      .read_data    (natural_data)
  );

  // matrix words of d0 for the lanes
  tf_enc_align #(
      .OFFSET(4)
  ) u_d0_align (
      .clk               (clk),
      .rst_n             (rst_n),
      .align_start       (core_start),
      .align_shift_select(shift_select_q),
      .align_push        (core_input_valid),
      .align_word        (core_input_data),
      .align_flush       (core_input_done),
      .align_write       (lane_write),
      .align_address     (lane_write_address),
      .align_data        (lane_write_data)
  );

  // encoder 1
  assign enc1_byte = natural_data[8*enc1_group_s1[4:0]+:8];
  assign enc1_first_bit = {enc1_group_s1, 3'b000};
  assign enc1_filler_mask = filler_mask(filler_q, enc1_first_bit);

  // filler bits of a group
  function automatic [7:0] filler_mask;
    input [TF_K_WIDTH-1:0] filler;
    input [TF_K_WIDTH-1:0] first_bit;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        filler_mask[bit_index] = ({1'b0, first_bit} + bit_index[TF_K_WIDTH:0]) < {1'b0, filler};
      end
    end
  endfunction

  tf_enc_rsc u_rsc1 (
      .rsc_code           (code_q),
      .rsc_state          (enc1_state),
      .rsc_bits           (enc1_bits_s2),
      .rsc_parity         (enc1_parity),
      .rsc_next_state     (enc1_next_state),
      .rsc_tail_systematic(enc1_tail_systematic),
      .rsc_tail_parity    (enc1_tail_parity)
  );

  assign enc1_word_next = merge_byte(enc1_word, enc1_parity, enc1_group_s2[4:0]);
  assign enc1_push = enc1_valid_s2 && (&enc1_group_s2[4:0] || enc1_last);

  function automatic [WIDTH-1:0] merge_byte;
    input [WIDTH-1:0] word;
    input [7:0] value;
    input [4:0] index;
    begin
      merge_byte = word;
      merge_byte[8*index+:8] = value;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc1_active   <= 1'b0;
      enc1_group    <= {GROUP_WIDTH{1'b0}};
      enc1_valid_s1 <= 1'b0;
      enc1_valid_s2 <= 1'b0;
      enc1_state    <= 4'd0;
      enc1_flush    <= 1'b0;
      enc1_settle   <= {SETTLE_CYCLES{1'b0}};
      enc1_done     <= 1'b0;
    end else begin
      enc1_flush  <= enc1_push && enc1_last && !core_stop;
      enc1_settle <= {enc1_settle[SETTLE_CYCLES-2:0], enc1_flush};
      if (core_start || core_stop) begin
        enc1_active   <= 1'b0;
        enc1_group    <= {GROUP_WIDTH{1'b0}};
        enc1_valid_s1 <= 1'b0;
        enc1_valid_s2 <= 1'b0;
        enc1_state    <= 4'd0;
        enc1_done     <= 1'b0;
      end else begin
        if (input_written && !encode_started && (table_mode_q || qpp_ready)) begin
          enc1_active <= 1'b1;
        end else if (enc1_active && enc1_group == last_group) begin
          enc1_active <= 1'b0;
        end
        if (enc1_active) begin
          enc1_group <= enc1_group + 1'b1;
        end
        enc1_valid_s1 <= enc1_active;
        enc1_valid_s2 <= enc1_valid_s1;
        if (enc1_valid_s2) begin
          enc1_state <= enc1_next_state;
        end
        if (enc1_settle[SETTLE_CYCLES-1]) begin
          enc1_done <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    enc1_group_s1 <= enc1_group;
    enc1_group_s2 <= enc1_group_s1;
    enc1_bits_s2  <= enc1_byte & ~enc1_filler_mask;
    if (enc1_valid_s2) begin
      enc1_word <= enc1_push ? {WIDTH{1'b0}} : enc1_word_next;
    end
  end

  // matrix words of d1
  tf_enc_align #(
      .OFFSET(4)
  ) u_d1_align (
      .clk               (clk),
      .rst_n             (rst_n),
      .align_start       (core_start),
      .align_shift_select(shift_select_q),
      .align_push        (enc1_push),
      .align_word        (enc1_word_next),
      .align_flush       (enc1_flush),
      .align_write       (d1_write),
      .align_address     (d1_write_address),
      .align_data        (d1_write_data)
  );

  tf_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (MATRIX_DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_d1_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (d1_write),
      .write_address(d1_write_address),
      .write_data   (d1_write_data),
      .read_enable  (match_read),
      .read_address (match_parity_address),
      .read_data    (match_d1_data)
  );

  // encoder 2 positions
  tf_enc_qpp u_qpp (
      .clk          (clk),
      .rst_n        (rst_n),
      .qpp_start    (core_start && core_table_mode == TF_ILV_QPP),
      .qpp_k        (core_k),
      .qpp_f1       (core_f1),
      .qpp_f2       (core_f2),
      .qpp_ready    (qpp_ready),
      .qpp_advance  (enc2_advance && !table_mode_q),
      .qpp_positions(qpp_positions)
  );

  assign table_entries = table_half ? core_table_data[WIDTH-1:WIDTH/2] :
      core_table_data[WIDTH/2-1:0];
  assign enc2_source_valid = table_mode_q ? (core_table_valid && table_ready) : qpp_ready;
  assign enc2_advance = enc2_active && enc2_source_valid && !core_stop;
  assign core_table_take = table_mode_q && enc2_advance && (table_half || enc2_last);

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [TF_K_WIDTH-1:0] table_position = table_entries[16*lane+:TF_K_WIDTH];
      wire [TF_K_WIDTH-1:0] position = enc2_position_s1[TF_K_WIDTH*lane+:TF_K_WIDTH];
      wire [TF_K_WIDTH-1:0] matrix_bit = position + {9'd0, shift_select_q, 3'd4};
      wire [7:0] bit_index = enc2_bit_index_s2[8*lane+:8];
      // A table entry of K or more ends the job with TABLE, and its read
      // would fall past the end of the RAM, so it is not issued.
      wire position_valid = position < core_k;

      assign enc2_source_position[TF_K_WIDTH*lane+:TF_K_WIDTH] = table_mode_q ? table_position :
          qpp_positions[TF_K_WIDTH*lane+:TF_K_WIDTH];

      // lanes 0 and 1 also serve the rate matcher once encoding is over
      if (lane < 2) begin : g_match
        assign lane_read[lane] = (enc2_valid_s1 && position_valid) || match_read;
        assign lane_address[ADDR_WIDTH*lane+:ADDR_WIDTH] = match_read ?
            (lane == 0 ? match_d0_address0 : match_d0_address1) : matrix_bit[TF_K_WIDTH-1:8];
      end else begin : g_gather
        assign lane_read[lane] = enc2_valid_s1 && position_valid;
        assign lane_address[ADDR_WIDTH*lane+:ADDR_WIDTH] = matrix_bit[TF_K_WIDTH-1:8];
      end

      always @(posedge clk) begin
        enc2_bit_index_s2[8*lane+:8] <= matrix_bit[7:0];
        enc2_filler_s2[lane] <= position < filler_q;
        enc2_bits_s3[lane] <= lane_data[WIDTH*lane+bit_index] && !enc2_filler_s2[lane];
      end

      tf_ram_1r1w #(
          .WIDTH     (WIDTH),
          .DEPTH     (MATRIX_DEPTH),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_lane_ram (
          .clk          (clk),
          .rst_n        (rst_n),
          .write_enable (lane_write),
          .write_address(lane_write_address),
          .write_data   (lane_write_data),
          .read_enable  (lane_read[lane]),
          .read_address (lane_address[ADDR_WIDTH*lane+:ADDR_WIDTH]),
          .read_data    (lane_data[WIDTH*lane+:WIDTH])
      );
    end
  endgenerate

  assign match_d0_data0 = lane_data[0+:WIDTH];
  assign match_d0_data1 = lane_data[WIDTH+:WIDTH];

  // encoder 2
  tf_enc_rsc u_rsc2 (
      .rsc_code           (code_q),
      .rsc_state          (enc2_state),
      .rsc_bits           (enc2_bits_s3),
      .rsc_parity         (enc2_parity),
      .rsc_next_state     (enc2_next_state),
      .rsc_tail_systematic(enc2_tail_systematic),
      .rsc_tail_parity    (enc2_tail_parity)
  );

  assign enc2_word_next = merge_byte(enc2_word, enc2_parity, enc2_group_s3[4:0]);
  assign enc2_push = enc2_valid_s3 && (&enc2_group_s3[4:0] || enc2_group_s3 == last_group);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc2_active   <= 1'b0;
      enc2_group    <= {GROUP_WIDTH{1'b0}};
      table_half    <= 1'b0;
      enc2_valid_s1 <= 1'b0;
      enc2_valid_s2 <= 1'b0;
      enc2_valid_s3 <= 1'b0;
      enc2_state    <= 4'd0;
      enc2_flush    <= 1'b0;
      enc2_settle   <= {SETTLE_CYCLES{1'b0}};
      enc2_done     <= 1'b0;
    end else begin
      enc2_flush  <= enc2_push && enc2_group_s3 == last_group && !core_stop;
      enc2_settle <= {enc2_settle[SETTLE_CYCLES-2:0], enc2_flush};
      if (core_start || core_stop) begin
        enc2_active   <= 1'b0;
        enc2_group    <= {GROUP_WIDTH{1'b0}};
        table_half    <= 1'b0;
        enc2_valid_s1 <= 1'b0;
        enc2_valid_s2 <= 1'b0;
        enc2_valid_s3 <= 1'b0;
        enc2_state    <= 4'd0;
        enc2_done     <= 1'b0;
      end else begin
        if (input_written && !encode_started && (table_mode_q || qpp_ready)) begin
          enc2_active <= 1'b1;
        end else if (enc2_advance && enc2_last) begin
          enc2_active <= 1'b0;
        end
        if (enc2_advance) begin
          enc2_group <= enc2_group + 1'b1;
          table_half <= !table_half;
        end
        enc2_valid_s1 <= enc2_advance;
        enc2_valid_s2 <= enc2_valid_s1;
        enc2_valid_s3 <= enc2_valid_s2;
        if (enc2_valid_s3) begin
          enc2_state <= enc2_next_state;
        end
        if (enc2_settle[SETTLE_CYCLES-1]) begin
          enc2_done <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (enc2_advance) begin
      enc2_position_s1 <= enc2_source_position;
      enc2_group_s1    <= enc2_group;
    end
    enc2_group_s2 <= enc2_group_s1;
    enc2_group_s3 <= enc2_group_s2;
    if (enc2_valid_s3) begin
      enc2_word <= enc2_push ? {WIDTH{1'b0}} : enc2_word_next;
    end
  end

  // matrix words of d2
  tf_enc_align #(
      .OFFSET(3)
  ) u_d2_align (
      .clk               (clk),
      .rst_n             (rst_n),
      .align_start       (core_start),
      .align_shift_select(shift_select_q),
      .align_push        (enc2_push),
      .align_word        (enc2_word_next),
      .align_flush       (enc2_flush),
      .align_write       (d2_write),
      .align_address     (d2_write_address),
      .align_data        (d2_write_data)
  );

  tf_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (MATRIX_DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_d2_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (d2_write),
      .write_address(d2_write_address),
      .write_data   (d2_write_data),
      .read_enable  (match_read),
      .read_address (match_parity_address),
      .read_data    (match_d2_data)
  );

  // table check beside encoder 2
  tf_enc_table u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .table_start   (core_start && core_table_mode == TF_ILV_TABLE),
      .table_k       (core_k),
      .table_stop    (core_stop),
      .table_valid   (enc2_advance && table_mode_q),
      .table_entries (table_entries),
      .table_verify  (core_table_verify),
      .table_ready   (table_ready),
      .table_fault   (core_table_fault),
      .table_verified(core_table_verified)
  );

  // tails, entries K to K + 3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_encode_done <= 1'b0;
      core_tail_d0     <= 4'd0;
      core_tail_d1     <= 4'd0;
      core_tail_d2     <= 4'd0;
    end else if (core_start) begin
      core_encode_done <= 1'b0;
    end else if (enc1_done && enc2_done && !core_encode_done) begin
      core_encode_done <= 1'b1;
      if (code_q == TF_CODE_CCSDS) begin
        core_tail_d0 <= enc1_tail_systematic;
        core_tail_d1 <= enc1_tail_parity;
        core_tail_d2 <= enc2_tail_parity;
      end else begin
        core_tail_d0 <= {
          enc2_tail_parity[1], enc2_tail_systematic[0], enc1_tail_parity[1], enc1_tail_systematic[0]
        };
        core_tail_d1 <= {
          enc2_tail_systematic[2], enc2_tail_parity[0], enc1_tail_systematic[2], enc1_tail_parity[0]
        };
        core_tail_d2 <= {
          enc2_tail_parity[2], enc2_tail_systematic[1], enc1_tail_parity[2], enc1_tail_systematic[1]
        };
      end
    end
  end

endmodule
