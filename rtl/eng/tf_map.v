// MAP unit for one sub-block, split into two segments that take turns cycle by
// cycle. A head counter walks slots of two cycles per window step. In slot k
// the beta array runs window k of both segments backwards from the read data,
// and the alpha array with the LLR stage runs window k - 1 forwards from the
// window buffer. A short sub-block is one segment with windows of 64 steps,
// and the other segment's cycles idle.
module tf_map (
    input          clk,
    input          rst_n,
    input          map_start,
    input          map_decoder,
    input          map_first_pass,
    input          map_code,
    input  [  1:0] map_correction,
    input  [  4:0] map_scale,
    input  [ 10:0] map_length,
    input          map_unit_first,
    input  [207:0] map_alpha_in,
    output [207:0] map_alpha_out,
    input  [207:0] map_beta_in,
    output [207:0] map_beta_out,
    input          stall,
    output         map_read_valid,
    output         map_read_pair,
    output         map_read_segment,
    output [ 10:0] map_read_step,
    // lane 1 unused by the radix-2 unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  [ 15:0] map_read_ls,
    input  [ 17:0] map_read_la,
    input  [ 15:0] map_read_lp,
    input  [ 55:0] map_read_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output [  1:0] map_out_valid,
    output [ 55:0] map_out_tag,
    output [ 17:0] map_out_extrinsic,
    output [ 15:0] map_out_ls,
    output [ 15:0] map_out_llr,
    output [  1:0] map_out_hard,
    output         map_done,
    output         map_busy
);

  `include "tf_defs.vh"

  localparam MW = TF_METRIC_WIDTH;
  localparam VW = TF_METRIC_VECTOR_WIDTH;

  // Boundary RAM layout per decoder. The beta at the start of window k of
  // segment s is at 18 s + k for k >= 1, the window 0 beta of segment 1
  // alternates between 18 and 0, and the alpha at the end of segment 0 is at 36.
  localparam BOUND_WINDOWS = 18;
  localparam BOUND_PER_DECODER = 2 * BOUND_WINDOWS + 1;
  localparam BOUND_DEPTH = 2 * BOUND_PER_DECODER;
  localparam BOUND_AW = 7;
  localparam [BOUND_AW-1:0] BOUND_ALPHA = 2 * BOUND_WINDOWS;
  localparam [BOUND_AW-1:0] BOUND_SEGMENT1 = BOUND_WINDOWS;
  localparam [BOUND_AW-1:0] BOUND_DECODER2 = BOUND_PER_DECODER;

  // Window buffer word {beta, A, B, Ls, tag}. Two segments take 32 words
  // each, and a short sub-block takes all 64.
  localparam BUF_WIDTH = VW + 10 + 8 + 8 + TF_MAP_TAG_WIDTH;
  localparam BUF_DEPTH = TF_SHORT_WINDOW_LENGTH;
  localparam BUF_AW = 6;

  // init vector sources
  localparam [1:0] INIT_UNIFORM = 2'd0;
  localparam [1:0] INIT_RAM = 2'd1;
  localparam [1:0] INIT_NEIGHBOUR = 2'd2;
  localparam [1:0] INIT_KNOWN = 2'd3;

  // token delays from the head, unstalled cycles
  localparam BETA_RAM_READ = TF_MAP_READ_LATENCY + 1;
  localparam BETA_ACS = TF_MAP_READ_LATENCY + 2;
  localparam BETA_STORE = BETA_ACS + 2;
  // The alpha side reads a window buffer word exactly one cycle before the
  // beta side rewrites it.
  localparam ALPHA_BUF_READ = BETA_ACS - 1;
  localparam ALPHA_RAM_READ = ALPHA_BUF_READ + 1;
  localparam ALPHA_ACS = ALPHA_BUF_READ + 2;
  localparam ALPHA_STORE = ALPHA_ACS + 2;
  localparam LLR_STAGES = 13;
  localparam DRAIN = ALPHA_ACS + LLR_STAGES + 1;

  localparam [MW-1:0] KNOWN_OTHER = (1 << MW) - TF_KNOWN_STATE_OFFSET;

  wire enable = ~stall;

  // settings
  reg map_busy_r;
  reg map_running;
  reg map_setup;
  reg map_decoder_r;
  reg map_first_pass_r;
  reg map_code_r;
  reg [1:0] map_correction_r;
  reg [4:0] map_scale_r;
  reg [10:0] map_length_r;
  reg map_unit_first_r;
  reg map_short;
  reg [1:0] map_parity;
  reg [5:0] map_drain;
  reg map_done_r;

  wire map_accept = enable & map_start & ~map_busy_r;
  wire map_head_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_decoder_r <= 1'b0;
      map_first_pass_r <= 1'b0;
      map_code_r <= TF_CODE_LTE;
      map_correction_r <= TF_CORR_MAXLOG;
      map_scale_r <= TF_SCALE_ONE;
      map_length_r <= 11'd0;
      map_unit_first_r <= 1'b0;
    end else if (map_accept) begin
      map_decoder_r <= map_decoder;
      map_first_pass_r <= map_first_pass;
      map_code_r <= map_code;
      map_correction_r <= map_correction;
      map_scale_r <= map_scale;
      map_length_r <= map_length;
      map_unit_first_r <= map_unit_first;
    end
  end

  // segment and window lengths
  reg [9:0] map_segment_length[0:1];
  reg [4:0] map_windows[0:1];
  reg [7:0] map_last_length[0:1];
  reg [7:0] map_window_length;

  wire map_length_short = (map_length_r <= TF_SHORT_SUBBLOCK_MAX[10:0]);
  wire map_length_one_window = (map_length_r <= TF_SHORT_WINDOW_LENGTH[10:0]);
  wire [7:0] map_length_less = map_length_r[7:0] - 8'd1;
  wire [9:0] map_length_0 = map_length_r[10:1] + {9'd0, map_length_r[0]};
  wire [9:0] map_length_1 = map_length_r[10:1];
  wire [9:0] map_length_0_less = map_length_0 - 10'd1;
  wire [9:0] map_length_1_less = map_length_1 - 10'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_short <= 1'b0;
      map_segment_length[0] <= 10'd0;
      map_segment_length[1] <= 10'd0;
      map_windows[0] <= 5'd0;
      map_windows[1] <= 5'd0;
      map_last_length[0] <= 8'd0;
      map_last_length[1] <= 8'd0;
      map_window_length <= 8'd0;
    end else if (enable && map_setup) begin
      map_short <= map_length_short;
      if (map_length_short) begin
        // slots shrink to a single window as short as the sub-block
        map_segment_length[0] <= map_length_r[9:0];
        map_segment_length[1] <= 10'd0;
        map_windows[0] <= {3'd0, map_length_less[7:6]} + 5'd1;
        map_windows[1] <= 5'd0;
        map_last_length[0] <= {2'd0, map_length_less[5:0]} + 8'd1;
        map_last_length[1] <= 8'd0;
        map_window_length <= map_length_one_window ? map_length_r[7:0] : TF_SHORT_WINDOW_LENGTH[7:0];
      end else begin
        map_segment_length[0] <= map_length_0;
        map_segment_length[1] <= map_length_1;
        map_windows[0] <= map_length_0_less[9:5] + 5'd1;
        map_windows[1] <= map_length_1_less[9:5] + 5'd1;
        map_last_length[0] <= {3'd0, map_length_0_less[4:0]} + 8'd1;
        map_last_length[1] <= {3'd0, map_length_1_less[4:0]} + 8'd1;
        map_window_length <= TF_WINDOW_LENGTH[7:0];
      end
    end
  end

  // run control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_busy_r  <= 1'b0;
      map_setup   <= 1'b0;
      map_running <= 1'b0;
      map_drain   <= 6'd0;
      map_done_r  <= 1'b0;
      map_parity  <= 2'b00;
    end else if (enable) begin
      map_done_r <= 1'b0;
      map_setup  <= map_accept;
      if (map_accept) begin
        map_busy_r <= 1'b1;
      end
      if (map_setup) begin
        map_running <= 1'b1;
      end
      if (map_running && map_head_last) begin
        map_running <= 1'b0;
        map_drain   <= DRAIN[5:0];
      end
      if (map_drain != 6'd0) begin
        map_drain <= map_drain - 6'd1;
        if (map_drain == 6'd1) begin
          map_done_r <= 1'b1;
          map_busy_r <= 1'b0;
          map_parity[map_decoder_r] <= ~map_parity[map_decoder_r];
        end
      end
    end
  end

  // head counter
  reg [4:0] map_slot;
  reg [7:0] map_phase;

  wire map_segment = map_phase[0];
  wire [6:0] map_index = map_phase[7:1];
  wire [7:0] map_final_phase = {map_last_length[0][6:0] - 7'd1, 1'b1};
  wire [7:0] map_slot_phase = {map_window_length[6:0] - 7'd1, 1'b1};

  assign map_head_last = (map_slot == map_windows[0]) && (map_phase == map_final_phase);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_slot  <= 5'd0;
      map_phase <= 8'd0;
    end else if (enable) begin
      if (!map_running) begin
        map_slot  <= 5'd0;
        map_phase <= 8'd0;
      end else if (map_phase == map_slot_phase) begin
        map_slot  <= map_slot + 5'd1;
        map_phase <= 8'd0;
      end else begin
        map_phase <= map_phase + 8'd1;
      end
    end
  end

  // beta side, window map_slot
  wire [4:0] head_windows = map_windows[map_segment];
  wire [7:0] head_last_length = map_last_length[map_segment];
  wire [4:0] head_windows_less = head_windows - 5'd1;
  wire head_beta_on = map_running && (map_slot < head_windows);
  wire head_beta_last = (map_slot == head_windows_less);
  wire [7:0] head_beta_length = head_beta_last ? head_last_length : map_window_length;
  wire [7:0] head_beta_back = head_beta_length - 8'd1 - {1'b0, map_index};
  wire head_beta_valid = head_beta_on && ({1'b0, map_index} < head_beta_length);
  wire head_beta_first = head_beta_on && (map_index == 7'd0);
  wire head_beta_end = head_beta_valid && (head_beta_back == 8'd0);
  wire [10:0] head_segment_base = map_segment ? {1'b0, map_segment_length[0]} : 11'd0;
  wire [10:0] head_window_base = map_short ? {4'd0, map_slot[0], 6'd0} : {1'b0, map_slot, 5'd0};
  wire [10:0] head_step = head_segment_base + head_window_base + {4'd0, head_beta_back[6:0]};
  wire [5:0] head_beta_down = map_slot[0] ? map_index[5:0] : ~map_index[5:0];
  wire [BUF_AW-1:0] head_beta_slot = map_short ? head_beta_down : {map_segment, head_beta_down[4:0]};
  wire [BOUND_AW-1:0] head_decoder_base = map_decoder_r ? BOUND_DECODER2 : {BOUND_AW{1'b0}};
  wire [BOUND_AW-1:0] head_segment_offset = map_segment ? BOUND_SEGMENT1 : {BOUND_AW{1'b0}};
  wire [BOUND_AW-1:0] head_swap_read = map_parity[map_decoder_r] ? {BOUND_AW{1'b0}} : BOUND_SEGMENT1;
  wire [BOUND_AW-1:0] head_swap_write = map_parity[map_decoder_r] ? BOUND_SEGMENT1 : {BOUND_AW{1'b0}};
  wire [BOUND_AW-1:0] head_window_index = head_segment_offset + {2'b00, map_slot};

  reg [1:0] head_beta_source;
  reg [BOUND_AW-1:0] head_beta_read_index;

  always @(*) begin
    head_beta_read_index = head_window_index + 7'd1;
    if (head_beta_last && (map_segment || map_short)) begin
      head_beta_source = INIT_NEIGHBOUR;
    end else if (map_first_pass_r) begin
      head_beta_source = INIT_UNIFORM;
    end else begin
      head_beta_source = INIT_RAM;
    end
    if (head_beta_last) begin
      head_beta_read_index = head_swap_read;
    end
  end

  wire head_beta_pending = (map_slot == 5'd0) && !map_segment;
  wire [BOUND_AW-1:0] head_beta_write_index = (map_slot == 5'd0) ? head_swap_write : head_window_index;

  // alpha side, window map_slot - 1
  wire [4:0] head_alpha_window = map_slot - 5'd1;
  wire head_alpha_on = map_running && (map_slot != 5'd0) && (head_alpha_window < head_windows);
  wire head_alpha_last = (head_alpha_window == head_windows_less);
  wire [7:0] head_alpha_length = head_alpha_last ? head_last_length : map_window_length;
  wire head_alpha_valid = head_alpha_on && ({1'b0, map_index} < head_alpha_length);
  wire head_alpha_first = head_alpha_on && (head_alpha_window == 5'd0) && (map_index == 7'd0);
  wire head_alpha_end = head_alpha_valid && head_alpha_last && ({1'b0, map_index} == head_alpha_length - 8'd1);
  wire [5:0] head_alpha_down = head_alpha_length[5:0] - 6'd1 - map_index[5:0];
  wire [5:0] head_alpha_up = map_index[5:0] - head_alpha_length[5:0];
  wire [5:0] head_alpha_read = head_alpha_window[0] ? head_alpha_down : head_alpha_up;
  wire [BUF_AW-1:0] head_alpha_slot = map_short ? head_alpha_read : {map_segment, head_alpha_read[4:0]};
  // end alpha of the last segment to the right neighbour, else to the
  // boundary RAM
  wire head_alpha_export = map_segment || map_short;

  reg [1:0] head_alpha_source;

  always @(*) begin
    if (!map_segment && map_unit_first_r) begin
      head_alpha_source = INIT_KNOWN;
    end else if (map_first_pass_r) begin
      head_alpha_source = INIT_UNIFORM;
    end else if (!map_segment) begin
      head_alpha_source = INIT_NEIGHBOUR;
    end else begin
      head_alpha_source = INIT_RAM;
    end
  end

  // tokens
  localparam BT_VALID = 0;
  localparam BT_FIRST = 1;
  localparam BT_END = 2;
  localparam BT_PENDING = 3;
  localparam BT_SOURCE = 4;
  localparam BT_READ = 6;
  localparam BT_WRITE = BT_READ + BOUND_AW;
  localparam BT_SLOT = BT_WRITE + BOUND_AW;
  localparam BT_WIDTH = BT_SLOT + BUF_AW;

  localparam AT_VALID = 0;
  localparam AT_FIRST = 1;
  localparam AT_END = 2;
  localparam AT_EXPORT = 3;
  localparam AT_SOURCE = 4;
  localparam AT_SLOT = 6;
  localparam AT_WIDTH = AT_SLOT + BUF_AW;

  wire [BT_WIDTH-1:0] head_beta_token;
  wire [AT_WIDTH-1:0] head_alpha_token;

  assign head_beta_token = {
    head_beta_slot,
    head_decoder_base + head_beta_write_index,
    head_decoder_base + head_beta_read_index,
    head_beta_source,
    head_beta_pending,
    head_beta_end,
    head_beta_first,
    head_beta_valid
  };

  assign head_alpha_token = {
    head_alpha_slot,
    head_alpha_source,
    head_alpha_export,
    head_alpha_end,
    head_alpha_first,
    head_alpha_valid
  };

  reg [BT_WIDTH-1:0] beta_token[0:BETA_STORE];
  reg [AT_WIDTH-1:0] alpha_token[0:ALPHA_STORE];
  reg map_read_valid_r;
  reg map_read_segment_r;
  reg [10:0] map_read_step_r;

  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage <= BETA_STORE; stage = stage + 1) begin
        beta_token[stage] <= {BT_WIDTH{1'b0}};
      end
      for (stage = 0; stage <= ALPHA_STORE; stage = stage + 1) begin
        alpha_token[stage] <= {AT_WIDTH{1'b0}};
      end
      map_read_valid_r <= 1'b0;
      map_read_segment_r <= 1'b0;
      map_read_step_r <= 11'd0;
    end else if (enable) begin
      beta_token[0]  <= head_beta_token;
      alpha_token[0] <= head_alpha_token;
      for (stage = 1; stage <= BETA_STORE; stage = stage + 1) begin
        beta_token[stage] <= beta_token[stage-1];
      end
      for (stage = 1; stage <= ALPHA_STORE; stage = stage + 1) begin
        alpha_token[stage] <= alpha_token[stage-1];
      end
      map_read_valid_r <= head_beta_valid;
      map_read_segment_r <= map_segment;
      map_read_step_r <= head_step;
    end
  end

  // read data and branch inputs
  reg [7:0] beta_ls_s5;
  reg [8:0] beta_la_s5;
  reg [7:0] beta_lp_s5;
  reg [TF_MAP_TAG_WIDTH-1:0] beta_tag_s5;
  reg [9:0] beta_a_s6;
  reg [7:0] beta_b_s6;
  reg [10:0] beta_ab_s6;
  reg [7:0] beta_ls_s6;
  reg [TF_MAP_TAG_WIDTH-1:0] beta_tag_s6;

  wire [9:0] beta_a_sum = {{2{beta_ls_s5[7]}}, beta_ls_s5} + {beta_la_s5[8], beta_la_s5};

  // We load zeros in idle cycles so that the slots of an idle segment compute
  // on known values. Otherwise a netlist run from X state sees X in the hold
  // logic that the synthesized ACS and LLR flops share with their neighbours.
  wire beta_read_live = beta_token[BETA_RAM_READ][BT_VALID];

  always @(posedge clk) begin
    if (enable) begin
      beta_ls_s5  <= map_read_ls[7:0];
      beta_la_s5  <= map_read_la[8:0];
      beta_lp_s5  <= map_read_lp[7:0];
      beta_tag_s5 <= map_read_tag[TF_MAP_TAG_WIDTH-1:0];
      if (beta_read_live) begin
        beta_a_s6   <= beta_a_sum;
        beta_b_s6   <= beta_lp_s5;
        beta_ab_s6  <= {beta_a_sum[9], beta_a_sum} + {{3{beta_lp_s5[7]}}, beta_lp_s5};
        beta_ls_s6  <= beta_ls_s5;
        beta_tag_s6 <= beta_tag_s5;
      end else begin
        beta_a_s6   <= 10'd0;
        beta_b_s6   <= 8'd0;
        beta_ab_s6  <= 11'd0;
        beta_ls_s6  <= 8'd0;
        beta_tag_s6 <= {TF_MAP_TAG_WIDTH{1'b0}};
      end
    end
  end

  // boundary RAM
  wire [BT_WIDTH-1:0] beta_read_token = beta_token[BETA_RAM_READ];
  wire [BT_WIDTH-1:0] beta_acs_token = beta_token[BETA_ACS];
  wire [BT_WIDTH-1:0] beta_store_token = beta_token[BETA_STORE];
  wire [AT_WIDTH-1:0] alpha_buf_token = alpha_token[ALPHA_BUF_READ];
  wire [AT_WIDTH-1:0] alpha_read_token = alpha_token[ALPHA_RAM_READ];
  wire [AT_WIDTH-1:0] alpha_acs_token = alpha_token[ALPHA_ACS];
  wire [AT_WIDTH-1:0] alpha_store_token = alpha_token[ALPHA_STORE];

  wire bound_beta_read = beta_read_token[BT_FIRST] && (beta_read_token[BT_SOURCE+:2] == INIT_RAM);
  wire bound_alpha_read = alpha_read_token[AT_FIRST] && (alpha_read_token[AT_SOURCE+:2] == INIT_RAM);
  wire bound_beta_write = beta_store_token[BT_END] && !beta_store_token[BT_PENDING];
  wire bound_alpha_write = alpha_store_token[AT_END] && !alpha_store_token[AT_EXPORT];
  wire bound_read_enable = enable && (bound_beta_read || bound_alpha_read);
  wire bound_write_enable = enable && (bound_beta_write || bound_alpha_write);
  wire [BOUND_AW-1:0] bound_read_address = bound_alpha_read ?
      (map_decoder_r ? BOUND_DECODER2 + BOUND_ALPHA : BOUND_ALPHA) : beta_read_token[BT_READ+:BOUND_AW];
  wire [BOUND_AW-1:0] bound_write_address = bound_alpha_write ?
      (map_decoder_r ? BOUND_DECODER2 + BOUND_ALPHA : BOUND_ALPHA) : beta_store_token[BT_WRITE+:BOUND_AW];
  wire [VW-1:0] bound_write_data;
  wire [VW-1:0] bound_read_data;
  wire [VW-1:0] beta_metrics;
  wire [VW-1:0] alpha_metrics;

  assign bound_write_data = bound_alpha_write ? alpha_metrics : beta_metrics;

  tf_ram_1r1w #(
      .WIDTH(VW),
      .DEPTH(BOUND_DEPTH),
      .ADDR_WIDTH(BOUND_AW)
  ) u_bound_ram (
      .clk(clk),
      .rst_n(rst_n),
      .write_enable(bound_write_enable),
      .write_address(bound_write_address),
      .write_data(bound_write_data),
      .read_enable(bound_read_enable),
      .read_address(bound_read_address),
      .read_data(bound_read_data)
  );

  // exported vectors, per decoder
  reg [VW-1:0] map_alpha_export [0:1];
  reg [VW-1:0] map_beta_export  [0:1];
  reg [VW-1:0] map_beta_pending;

  always @(posedge clk) begin
    if (enable) begin
      if (map_accept && map_first_pass) begin
        map_alpha_export[map_decoder] <= {VW{1'b0}};
        map_beta_export[map_decoder]  <= {VW{1'b0}};
      end
      if (beta_store_token[BT_END] && beta_store_token[BT_PENDING]) begin
        map_beta_pending <= beta_metrics;
      end
      if (alpha_store_token[AT_END] && alpha_store_token[AT_EXPORT]) begin
        map_alpha_export[map_decoder_r] <= alpha_metrics;
      end
      if (map_drain == 6'd1) begin
        map_beta_export[map_decoder_r] <= map_beta_pending;
      end
    end
  end

  assign map_alpha_out = map_alpha_export[map_decoder_r];
  assign map_beta_out  = map_beta_export[map_decoder_r];

  // Neighbour vectors are registered a cycle before use to keep the input
  // ports off the ACS path. Both are stable for the whole half-iteration
  // around the cycle we need them.
  reg [VW-1:0] map_alpha_neighbour;
  reg [VW-1:0] map_beta_neighbour;

  always @(posedge clk) begin
    if (enable) begin
      map_alpha_neighbour <= map_alpha_in;
      map_beta_neighbour  <= map_beta_in;
    end
  end

  // beta recursion
  reg [VW-1:0] beta_init;
  wire [VW-1:0] beta_metrics_in;

  // idle cycles restart from zeros
  wire beta_acs_init = beta_acs_token[BT_FIRST] || !beta_acs_token[BT_VALID];

  always @(*) begin
    case (beta_acs_token[BT_SOURCE+:2])
      INIT_RAM: beta_init = bound_read_data;
      INIT_NEIGHBOUR: beta_init = map_beta_neighbour;
      default: beta_init = {VW{1'b0}};
    endcase
    if (!beta_acs_token[BT_VALID]) begin
      beta_init = {VW{1'b0}};
    end
  end

  tf_map_acs #(
      .BACKWARD(1)
  ) u_beta_acs (
      .clk(clk),
      .enable(enable),
      .code(map_code_r),
      .correction(map_correction_r),
      .init(beta_acs_init),
      .init_metrics(beta_init),
      .gamma_a(beta_a_s6),
      .gamma_b(beta_b_s6),
      .gamma_ab(beta_ab_s6),
      .metrics_in(beta_metrics_in),
      .metrics(beta_metrics)
  );

  // window buffer
  wire [BUF_WIDTH-1:0] buf_read_data;

  tf_ram_1r1w #(
      .WIDTH(BUF_WIDTH),
      .DEPTH(BUF_DEPTH),
      .ADDR_WIDTH(BUF_AW)
  ) u_window_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .write_enable(enable && beta_acs_token[BT_VALID]),
      .write_address(beta_acs_token[BT_SLOT+:BUF_AW]),
      .write_data({beta_metrics_in, beta_a_s6, beta_b_s6, beta_ls_s6, beta_tag_s6}),
      .read_enable(enable && alpha_buf_token[AT_VALID]),
      .read_address(alpha_buf_token[AT_SLOT+:BUF_AW]),
      .read_data(buf_read_data)
  );

  reg [VW-1:0] alpha_beta_s7;
  reg [9:0] alpha_a_s7;
  reg [7:0] alpha_b_s7;
  reg [10:0] alpha_ab_s7;
  reg [7:0] alpha_ls_s7;
  reg [TF_MAP_TAG_WIDTH-1:0] alpha_tag_s7;

  wire [9:0] buf_a = buf_read_data[TF_MAP_TAG_WIDTH+16+:10];
  wire [7:0] buf_b = buf_read_data[TF_MAP_TAG_WIDTH+8+:8];

  always @(posedge clk) begin
    if (enable) begin
      if (alpha_read_token[AT_VALID]) begin
        alpha_beta_s7 <= buf_read_data[BUF_WIDTH-1-:VW];
        alpha_a_s7 <= buf_a;
        alpha_b_s7 <= buf_b;
        alpha_ab_s7 <= {buf_a[9], buf_a} + {{3{buf_b[7]}}, buf_b};
        alpha_ls_s7 <= buf_read_data[TF_MAP_TAG_WIDTH+:8];
        alpha_tag_s7 <= buf_read_data[TF_MAP_TAG_WIDTH-1:0];
      end else begin
        alpha_beta_s7 <= {VW{1'b0}};
        alpha_a_s7 <= 10'd0;
        alpha_b_s7 <= 8'd0;
        alpha_ab_s7 <= 11'd0;
        alpha_ls_s7 <= 8'd0;
        alpha_tag_s7 <= {TF_MAP_TAG_WIDTH{1'b0}};
      end
    end
  end

  // alpha recursion
  reg [VW-1:0] alpha_init;
  wire [VW-1:0] alpha_metrics_in;

  wire alpha_acs_init = alpha_acs_token[AT_FIRST] || !alpha_acs_token[AT_VALID];

  always @(*) begin
    case (alpha_acs_token[AT_SOURCE+:2])
      INIT_RAM: alpha_init = bound_read_data;
      INIT_NEIGHBOUR: alpha_init = map_alpha_neighbour;
      INIT_KNOWN: alpha_init = {{(TF_STATES - 1) {KNOWN_OTHER}}, {MW{1'b0}}};
      default: alpha_init = {VW{1'b0}};
    endcase
    if (!alpha_acs_token[AT_VALID]) begin
      alpha_init = {VW{1'b0}};
    end
  end

  tf_map_acs #(
      .BACKWARD(0)
  ) u_alpha_acs (
      .clk(clk),
      .enable(enable),
      .code(map_code_r),
      .correction(map_correction_r),
      .init(alpha_acs_init),
      .init_metrics(alpha_init),
      .gamma_a(alpha_a_s7),
      .gamma_b(alpha_b_s7),
      .gamma_ab(alpha_ab_s7),
      .metrics_in(alpha_metrics_in),
      .metrics(alpha_metrics)
  );

  // LLR stage
  wire                        llr_out_valid;
  wire [TF_MAP_TAG_WIDTH-1:0] llr_out_tag;
  wire [                 8:0] llr_out_extrinsic;
  wire [                 7:0] llr_out_ls;
  wire [                 7:0] llr_out_llr;
  wire                        llr_out_hard;

  tf_map_llr u_llr (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .code(map_code_r),
      .correction(map_correction_r),
      .scale(map_scale_r),
      .in_valid(alpha_acs_token[AT_VALID]),
      .alpha(alpha_metrics_in),
      .beta(alpha_beta_s7),
      .gamma_a(alpha_a_s7),
      .gamma_b(alpha_b_s7),
      .in_ls(alpha_ls_s7),
      .in_tag(alpha_tag_s7),
      .out_valid(llr_out_valid),
      .out_tag(llr_out_tag),
      .out_extrinsic(llr_out_extrinsic),
      .out_ls(llr_out_ls),
      .out_llr(llr_out_llr),
      .out_hard(llr_out_hard)
  );

  // one step per cycle, on lane 0
  assign map_out_valid = {1'b0, llr_out_valid};
  assign map_out_tag = {{TF_MAP_TAG_WIDTH{1'b0}}, llr_out_tag};
  assign map_out_extrinsic = {9'd0, llr_out_extrinsic};
  assign map_out_ls = {8'd0, llr_out_ls};
  assign map_out_llr = {8'd0, llr_out_llr};
  assign map_out_hard = {1'b0, llr_out_hard};

  assign map_read_valid = map_read_valid_r;
  assign map_read_pair = 1'b0;
  assign map_read_segment = map_read_segment_r;
  assign map_read_step = map_read_step_r;
  assign map_done = map_done_r;
  assign map_busy = map_busy_r;

endmodule
