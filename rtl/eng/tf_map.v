// MAP unit for one sub-block, two trellis steps per cycle. The sub-block is
// split into two segments that take turns cycle by cycle, and each segment
// moves by one pair of steps every two cycles. A head counter walks slots of
// W cycles, and in slot k the beta array runs window k of both segments
// backwards from the read data while the alpha array and the two LLR stages
// run window k - 1 forwards from the window buffer. A short sub-block is one
// segment with windows of 64 steps, and the other segment's cycles idle.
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
    input  [ 15:0] map_read_ls,
    input  [ 17:0] map_read_la,
    input  [ 15:0] map_read_lp,
    input  [ 55:0] map_read_tag,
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
  localparam TW = TF_MAP_TAG_WIDTH;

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

  // Window buffer banks of 32 words. Bank 0 holds the step of a beta pair
  // that the backward recursion takes first, bank 1 the other one. Two
  // segments take 16 words each, and a short sub-block takes all 32.
  localparam SIDE_WIDTH = 10 + 8 + 8 + TW;
  localparam BUF_AW = 5;

  // init vector sources
  localparam [1:0] INIT_UNIFORM = 2'd0;
  localparam [1:0] INIT_RAM = 2'd1;
  localparam [1:0] INIT_NEIGHBOUR = 2'd2;
  localparam [1:0] INIT_KNOWN = 2'd3;

  // Token delays from the head, in unstalled cycles. Both arrays enter the
  // loop in the same cycle. The alpha side reads each buffer word exactly one
  // cycle before the beta side rewrites it.
  localparam BRANCH = TF_MAP_READ_LATENCY;
  localparam SIDE_READ = BRANCH - 1;
  localparam INIT_MUX = BRANCH + 1;
  localparam ACS = BRANCH + 2;
  localparam BETA_READ = ACS + 1;
  localparam STORE = ACS + 2;
  localparam LLR_STAGES = 13;
  localparam DRAIN = STORE + LLR_STAGES + 1;

  localparam [MW-1:0] KNOWN_OTHER = (1 << MW) - TF_KNOWN_STATE_OFFSET;

  wire enable = ~stall;

  // settings
  reg map_busy_r;
  reg map_running;
  reg map_fetch;
  reg map_fetched;
  reg map_decoder_r;
  reg map_first_pass_r;
  reg map_code_r;
  reg [1:0] map_correction_r;
  reg [4:0] map_scale_r;
  reg map_unit_first_r;
  reg [1:0] map_parity;
  reg [4:0] map_drain;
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
      map_unit_first_r <= 1'b0;
    end else if (map_accept) begin
      map_decoder_r <= map_decoder;
      map_first_pass_r <= map_first_pass;
      map_code_r <= map_code;
      map_correction_r <= map_correction;
      map_scale_r <= map_scale;
      map_unit_first_r <= map_unit_first;
    end
  end

  // segment and window geometry, in pairs of steps
  reg map_short;
  reg [9:0] map_segment_length;
  reg [4:0] map_windows[0:1];
  reg [5:0] map_last_pairs[0:1];
  reg map_last_odd[0:1];
  reg [5:0] map_window_pairs;

  wire start_short = (map_length <= TF_SHORT_SUBBLOCK_MAX[10:0]);
  wire start_one_window = (map_length <= TF_SHORT_WINDOW_LENGTH[10:0]);
  wire [9:0] start_length_0 = map_length[10:1] + {9'd0, map_length[0]};
  wire [9:0] start_length_1 = map_length[10:1];
  wire [7:0] start_short_less = map_length[7:0] - 8'd1;
  wire [9:0] start_length_0_less = start_length_0 - 10'd1;
  wire [9:0] start_length_1_less = start_length_1 - 10'd1;
  wire [6:0] start_short_last = {1'b0, start_short_less[5:0]} + 7'd1;
  wire [5:0] start_last_0 = {1'b0, start_length_0_less[4:0]} + 6'd1;
  wire [5:0] start_last_1 = {1'b0, start_length_1_less[4:0]} + 6'd1;
  wire [5:0] start_short_pairs = start_short_last[6:1] + {5'd0, start_short_last[0]};
  wire [5:0] start_pairs_0 = {1'b0, start_last_0[5:1]} + {5'd0, start_last_0[0]};
  wire [5:0] start_pairs_1 = {1'b0, start_last_1[5:1]} + {5'd0, start_last_1[0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_short <= 1'b0;
      map_segment_length <= 10'd0;
      map_windows[0] <= 5'd0;
      map_windows[1] <= 5'd0;
      map_last_pairs[0] <= 6'd0;
      map_last_pairs[1] <= 6'd0;
      map_last_odd[0] <= 1'b0;
      map_last_odd[1] <= 1'b0;
      map_window_pairs <= 6'd0;
    end else if (map_accept) begin
      map_short <= start_short;
      if (start_short) begin
        // slots shrink to a single window as short as the sub-block
        map_segment_length <= map_length[9:0];
        map_windows[0] <= {3'd0, start_short_less[7:6]} + 5'd1;
        map_windows[1] <= 5'd0;
        map_last_pairs[0] <= start_short_pairs;
        map_last_pairs[1] <= 6'd0;
        map_last_odd[0] <= start_short_last[0];
        map_last_odd[1] <= 1'b0;
        map_window_pairs <= start_one_window ? start_short_pairs : TF_SHORT_WINDOW_LENGTH[6:1];
      end else begin
        map_segment_length <= start_length_0;
        map_windows[0] <= start_length_0_less[9:5] + 5'd1;
        map_windows[1] <= start_length_1_less[9:5] + 5'd1;
        map_last_pairs[0] <= start_pairs_0;
        map_last_pairs[1] <= start_pairs_1;
        map_last_odd[0] <= start_last_0[0];
        map_last_odd[1] <= start_last_1[0];
        map_window_pairs <= TF_WINDOW_LENGTH[6:1];
      end
    end
  end

  // run control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_busy_r  <= 1'b0;
      map_running <= 1'b0;
      map_fetch   <= 1'b0;
      map_fetched <= 1'b0;
      map_drain   <= 5'd0;
      map_done_r  <= 1'b0;
      map_parity  <= 2'b00;
    end else if (enable) begin
      map_done_r  <= 1'b0;
      map_fetch   <= map_accept && !map_first_pass && !start_short;
      map_fetched <= map_fetch;
      if (map_accept) begin
        map_busy_r  <= 1'b1;
        map_running <= 1'b1;
      end
      if (map_running && map_head_last) begin
        map_running <= 1'b0;
        map_drain   <= DRAIN[4:0];
      end
      if (map_drain != 5'd0) begin
        map_drain <= map_drain - 5'd1;
        if (map_drain == 5'd1) begin
          map_done_r <= 1'b1;
          map_busy_r <= 1'b0;
          map_parity[map_decoder_r] <= ~map_parity[map_decoder_r];
        end
      end
    end
  end

  // head counter
  reg [4:0] map_slot;
  reg [6:0] map_phase;

  wire map_segment = map_phase[0];
  wire [5:0] map_index = map_phase[6:1];
  wire [6:0] map_final_phase = {map_last_pairs[0] - 6'd1, 1'b1};
  wire [6:0] map_slot_phase = {map_window_pairs - 6'd1, 1'b1};

  assign map_head_last = (map_slot == map_windows[0]) && (map_phase == map_final_phase);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_slot  <= 5'd0;
      map_phase <= 7'd0;
    end else if (enable) begin
      if (!map_running) begin
        map_slot  <= 5'd0;
        map_phase <= 7'd0;
      end else if (map_phase == map_slot_phase) begin
        map_slot  <= map_slot + 5'd1;
        map_phase <= 7'd0;
      end else begin
        map_phase <= map_phase + 7'd1;
      end
    end
  end

  // Beta side, window map_slot. Pair i covers steps L - 2 - 2i and L - 1 - 2i
  // of a window of L steps, and an odd window ends on its first step alone.
  wire [4:0] head_windows = map_windows[map_segment];
  wire [4:0] head_windows_less = head_windows - 5'd1;
  wire head_beta_on = map_running && (map_slot < head_windows);
  wire head_beta_last = (map_slot == head_windows_less);
  wire [5:0] head_beta_pairs = head_beta_last ? map_last_pairs[map_segment] : map_window_pairs;
  wire head_beta_odd = head_beta_last && map_last_odd[map_segment];
  wire [5:0] head_beta_back = head_beta_pairs - 6'd1 - map_index;
  wire head_beta_valid = head_beta_on && (map_index < head_beta_pairs);
  wire head_beta_first = head_beta_on && (map_index == 6'd0);
  wire head_beta_end = head_beta_valid && (head_beta_back == 6'd0);
  wire head_beta_pair = !(head_beta_odd && head_beta_end);
  wire [6:0] head_beta_lower = head_beta_pair ? {head_beta_back, 1'b0} - {6'd0, head_beta_odd} : 7'd0;
  wire [10:0] head_segment_base = map_segment ? {1'b0, map_segment_length} : 11'd0;
  wire [10:0] head_window_base = map_short ? {4'd0, map_slot[0], 6'd0} : {1'b0, map_slot, 5'd0};
  wire [10:0] head_step = head_segment_base + head_window_base + {4'd0, head_beta_lower};
  wire [4:0] head_beta_row = map_slot[0] ? map_index[4:0] : ~map_index[4:0];
  wire [BUF_AW-1:0] head_beta_address = map_short ? head_beta_row : {map_segment, head_beta_row[3:0]};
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

  // Alpha side, window map_slot - 1. Pair i covers steps 2i and 2i + 1, and an
  // odd window ends on its last step alone. The buffer rows count from the
  // window end, so in an odd window the two banks sit one row apart.
  wire [4:0] head_alpha_window = map_slot - 5'd1;
  wire head_alpha_on = map_running && (map_slot != 5'd0) && (head_alpha_window < head_windows);
  wire head_alpha_last = (head_alpha_window == head_windows_less);
  wire [5:0] head_alpha_pairs = head_alpha_last ? map_last_pairs[map_segment] : map_window_pairs;
  wire head_alpha_odd = head_alpha_last && map_last_odd[map_segment];
  wire [5:0] head_alpha_back = head_alpha_pairs - 6'd1 - map_index;
  wire head_alpha_valid = head_alpha_on && (map_index < head_alpha_pairs);
  wire head_alpha_first = head_alpha_on && (head_alpha_window == 5'd0) && (map_index == 6'd0);
  wire head_alpha_tail = head_alpha_valid && (head_alpha_back == 6'd0);
  wire head_alpha_end = head_alpha_tail && head_alpha_last;
  wire head_alpha_pair = !(head_alpha_odd && head_alpha_tail);
  wire [4:0] head_alpha_row_0 = head_alpha_back[4:0];
  wire [4:0] head_alpha_row_1 = head_alpha_back[4:0] - {4'd0, head_alpha_odd};
  wire [4:0] head_alpha_read_0 = head_alpha_window[0] ? head_alpha_row_0 : ~head_alpha_row_0;
  wire [4:0] head_alpha_read_1 = head_alpha_window[0] ? head_alpha_row_1 : ~head_alpha_row_1;
  wire [BUF_AW-1:0] head_alpha_address_0 = map_short ? head_alpha_read_0 : {map_segment, head_alpha_read_0[3:0]};
  wire [BUF_AW-1:0] head_alpha_address_1 = map_short ? head_alpha_read_1 : {map_segment, head_alpha_read_1[3:0]};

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
  localparam BT_PAIR = 4;
  localparam BT_SOURCE = 5;
  localparam BT_READ = 7;
  localparam BT_WRITE = BT_READ + BOUND_AW;
  localparam BT_ADDRESS = BT_WRITE + BOUND_AW;
  localparam BT_WIDTH = BT_ADDRESS + BUF_AW;

  localparam AT_VALID = 0;
  localparam AT_FIRST = 1;
  localparam AT_END = 2;
  localparam AT_EXPORT = 3;
  localparam AT_PAIR = 4;
  localparam AT_ODD = 5;
  localparam AT_SOURCE = 6;
  localparam AT_ADDRESS_0 = 8;
  localparam AT_ADDRESS_1 = AT_ADDRESS_0 + BUF_AW;
  localparam AT_WIDTH = AT_ADDRESS_1 + BUF_AW;

  wire [BT_WIDTH-1:0] head_beta_token;
  wire [AT_WIDTH-1:0] head_alpha_token;

  assign head_beta_token = {
    head_beta_address,
    head_decoder_base + head_beta_write_index,
    head_decoder_base + head_beta_read_index,
    head_beta_source,
    head_beta_pair,
    head_beta_pending,
    head_beta_end,
    head_beta_first,
    head_beta_valid
  };

  assign head_alpha_token = {
    head_alpha_address_1,
    head_alpha_address_0,
    head_alpha_source,
    head_alpha_odd,
    head_alpha_pair,
    head_alpha_export,
    head_alpha_end,
    head_alpha_first,
    head_alpha_valid
  };

  reg [BT_WIDTH-1:0] beta_token[0:STORE];
  reg [AT_WIDTH-1:0] alpha_token[0:STORE];
  reg map_read_valid_r;
  reg map_read_pair_r;
  reg map_read_segment_r;
  reg [10:0] map_read_step_r;

  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage <= STORE; stage = stage + 1) begin
        beta_token[stage]  <= {BT_WIDTH{1'b0}};
        alpha_token[stage] <= {AT_WIDTH{1'b0}};
      end
      map_read_valid_r <= 1'b0;
      map_read_pair_r <= 1'b0;
      map_read_segment_r <= 1'b0;
      map_read_step_r <= 11'd0;
    end else if (enable) begin
      beta_token[0]  <= head_beta_token;
      alpha_token[0] <= head_alpha_token;
      for (stage = 1; stage <= STORE; stage = stage + 1) begin
        beta_token[stage]  <= beta_token[stage-1];
        alpha_token[stage] <= alpha_token[stage-1];
      end
      map_read_valid_r <= head_beta_valid;
      map_read_pair_r <= head_beta_valid && head_beta_pair;
      map_read_segment_r <= map_segment;
      map_read_step_r <= head_step;
    end
  end

  wire [BT_WIDTH-1:0] beta_branch_token = beta_token[BRANCH];
  wire [BT_WIDTH-1:0] beta_init_token = beta_token[INIT_MUX];
  wire [BT_WIDTH-1:0] beta_acs_token = beta_token[ACS];
  wire [BT_WIDTH-1:0] beta_store_token = beta_token[STORE];
  wire [AT_WIDTH-1:0] alpha_side_token = alpha_token[SIDE_READ];
  wire [AT_WIDTH-1:0] alpha_branch_token = alpha_token[BRANCH];
  wire [AT_WIDTH-1:0] alpha_init_token = alpha_token[INIT_MUX];
  wire [AT_WIDTH-1:0] alpha_acs_token = alpha_token[ACS];
  wire [AT_WIDTH-1:0] alpha_read_token = alpha_token[BETA_READ];
  wire [AT_WIDTH-1:0] alpha_store_token = alpha_token[STORE];

  wire beta_read_live = beta_branch_token[BT_VALID];
  wire beta_read_pair = beta_branch_token[BT_PAIR];

  // window buffer ports
  wire [BUF_AW-1:0] side_write_address = beta_branch_token[BT_ADDRESS+:BUF_AW];
  wire [BUF_AW-1:0] side_read_address_0 = alpha_side_token[AT_ADDRESS_0+:BUF_AW];
  wire [BUF_AW-1:0] side_read_address_1 = alpha_side_token[AT_ADDRESS_1+:BUF_AW];
  wire side_write_0 = enable && beta_read_live;
  wire side_write_1 = enable && beta_read_live && beta_read_pair;
  wire side_read_0 = enable && alpha_side_token[AT_VALID];
  wire side_read_1 = enable && alpha_side_token[AT_VALID] && alpha_side_token[AT_PAIR];
  wire [BUF_AW-1:0] beta_write_address = beta_store_token[BT_ADDRESS+:BUF_AW];
  wire [BUF_AW-1:0] beta_read_address_0 = alpha_read_token[AT_ADDRESS_0+:BUF_AW];
  wire [BUF_AW-1:0] beta_read_address_1 = alpha_read_token[AT_ADDRESS_1+:BUF_AW];
  wire beta_mid_live = beta_store_token[BT_VALID] && beta_store_token[BT_PAIR];
  wire beta_write_0 = enable && beta_store_token[BT_VALID];
  wire beta_write_1 = enable && beta_mid_live;
  wire beta_read_0 = enable && alpha_read_token[AT_VALID];
  wire beta_read_1 = enable && alpha_read_token[AT_VALID] && alpha_read_token[AT_PAIR];
  wire alpha_mid_live = alpha_store_token[AT_VALID] && alpha_store_token[AT_PAIR];

  wire [9:0] beta_first_a;
  wire [7:0] beta_first_b;
  wire [9:0] beta_second_a;
  wire [7:0] beta_second_b;
  wire [9:0] alpha_first_a;
  wire [7:0] alpha_first_b;
  wire [9:0] alpha_second_a;
  wire [7:0] alpha_second_b;
  wire [SIDE_WIDTH-1:0] llr_side_0;
  wire [SIDE_WIDTH-1:0] llr_side_1;
  wire [VW-1:0] llr_beta_0;
  wire [VW-1:0] llr_beta_1;
  wire [VW-1:0] beta_metrics_in;
  wire [VW-1:0] beta_metrics_mid;

  tf_map_buffer u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .read_live(beta_read_live),
      .read_pair(beta_read_pair),
      .read_ls(map_read_ls),
      .read_la(map_read_la),
      .read_lp(map_read_lp),
      .read_tag(map_read_tag),
      .beta_first_a(beta_first_a),
      .beta_first_b(beta_first_b),
      .beta_second_a(beta_second_a),
      .beta_second_b(beta_second_b),
      .side_write_0(side_write_0),
      .side_write_1(side_write_1),
      .side_write_address(side_write_address),
      .side_read_0(side_read_0),
      .side_read_1(side_read_1),
      .side_read_address_0(side_read_address_0),
      .side_read_address_1(side_read_address_1),
      .side_live(alpha_branch_token[AT_VALID]),
      .side_pair(alpha_branch_token[AT_PAIR]),
      .side_odd(alpha_branch_token[AT_ODD]),
      .alpha_first_a(alpha_first_a),
      .alpha_first_b(alpha_first_b),
      .alpha_second_a(alpha_second_a),
      .alpha_second_b(alpha_second_b),
      .side_late_0(llr_side_0),
      .side_late_1(llr_side_1),
      .beta_write_0(beta_write_0),
      .beta_write_1(beta_write_1),
      .beta_write_address(beta_write_address),
      .beta_source(beta_metrics_in),
      .beta_middle(beta_metrics_mid),
      .beta_read_0(beta_read_0),
      .beta_read_1(beta_read_1),
      .beta_read_address_0(beta_read_address_0),
      .beta_read_address_1(beta_read_address_1),
      .beta_live(alpha_store_token[AT_VALID]),
      .beta_pair(alpha_store_token[AT_PAIR]),
      .beta_odd(alpha_store_token[AT_ODD]),
      .beta_lane_0(llr_beta_0),
      .beta_lane_1(llr_beta_1)
  );

  // boundary RAM
  wire bound_beta_read = beta_branch_token[BT_FIRST] && (beta_branch_token[BT_SOURCE+:2] == INIT_RAM);
  wire bound_alpha_read = map_fetch;
  wire bound_beta_write = beta_store_token[BT_END] && !beta_store_token[BT_PENDING];
  wire bound_alpha_write = alpha_store_token[AT_END] && !alpha_store_token[AT_EXPORT];
  wire bound_read_enable = enable && (bound_beta_read || bound_alpha_read);
  wire bound_write_enable = enable && (bound_beta_write || bound_alpha_write);
  wire [BOUND_AW-1:0] bound_alpha_address = map_decoder_r ? BOUND_DECODER2 + BOUND_ALPHA : BOUND_ALPHA;
  wire [BOUND_AW-1:0] bound_read_address = bound_alpha_read ? bound_alpha_address : beta_branch_token[BT_READ+:BOUND_AW];
  wire [BOUND_AW-1:0] bound_write_address = bound_alpha_write ? bound_alpha_address : beta_store_token[BT_WRITE+:BOUND_AW];
  wire [VW-1:0] bound_write_data;
  wire [VW-1:0] bound_read_data;
  wire [VW-1:0] beta_metrics;
  wire [VW-1:0] alpha_metrics;
  wire [VW-1:0] alpha_metrics_mid;

  // a single step ends on the off-loop result
  wire [VW-1:0] beta_start = beta_store_token[BT_PAIR] ? beta_metrics : beta_metrics_mid;
  wire [VW-1:0] alpha_end = alpha_store_token[AT_PAIR] ? alpha_metrics : alpha_metrics_mid;

  assign bound_write_data = bound_alpha_write ? alpha_end : beta_start;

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

  // The alpha at the start of segment 1 is fetched right after the start,
  // because its turn in the slot coincides with a beta read.
  reg [VW-1:0] map_alpha_stored;

  always @(posedge clk) begin
    if (enable && map_fetched) begin
      map_alpha_stored <= bound_read_data;
    end
  end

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
        map_beta_pending <= beta_start;
      end
      if (alpha_store_token[AT_END] && alpha_store_token[AT_EXPORT]) begin
        map_alpha_export[map_decoder_r] <= alpha_end;
      end
      if (map_drain == 5'd1) begin
        map_beta_export[map_decoder_r] <= map_beta_pending;
      end
    end
  end

  assign map_alpha_out = map_alpha_export[map_decoder_r];
  assign map_beta_out  = map_beta_export[map_decoder_r];

  // init vectors, registered in front of the loop
  reg [VW-1:0] beta_init;
  reg [VW-1:0] alpha_init;

  always @(posedge clk) begin
    if (enable) begin
      if (!beta_init_token[BT_VALID]) begin
        beta_init <= {VW{1'b0}};
      end else begin
        case (beta_init_token[BT_SOURCE+:2])
          INIT_RAM: beta_init <= bound_read_data;
          INIT_NEIGHBOUR: beta_init <= map_beta_in;
          default: beta_init <= {VW{1'b0}};
        endcase
      end
      if (!alpha_init_token[AT_VALID]) begin
        alpha_init <= {VW{1'b0}};
      end else begin
        case (alpha_init_token[AT_SOURCE+:2])
          INIT_RAM: alpha_init <= map_alpha_stored;
          INIT_NEIGHBOUR: alpha_init <= map_alpha_in;
          INIT_KNOWN: alpha_init <= {{(TF_STATES - 1) {KNOWN_OTHER}}, {MW{1'b0}}};
          default: alpha_init <= {VW{1'b0}};
        endcase
      end
    end
  end

  // recursions, idle cycles restart from zeros
  wire [VW-1:0] alpha_metrics_in;
  wire beta_acs_live = beta_acs_token[BT_VALID];
  wire alpha_acs_live = alpha_acs_token[AT_VALID];
  wire beta_acs_init = beta_acs_token[BT_FIRST] || !beta_acs_live;
  wire alpha_acs_init = alpha_acs_token[AT_FIRST] || !alpha_acs_live;

  tf_map_acs #(
      .BACKWARD(1)
  ) u_beta_acs (
      .clk(clk),
      .enable(enable),
      .code(map_code_r),
      .correction(map_correction_r),
      .first_a(beta_first_a),
      .first_b(beta_first_b),
      .second_a(beta_second_a),
      .second_b(beta_second_b),
      .init(beta_acs_init),
      .init_metrics(beta_init),
      .metrics_in(beta_metrics_in),
      .metrics_mid(beta_metrics_mid),
      .metrics(beta_metrics)
  );

  tf_map_acs #(
      .BACKWARD(0)
  ) u_alpha_acs (
      .clk(clk),
      .enable(enable),
      .code(map_code_r),
      .correction(map_correction_r),
      .first_a(alpha_first_a),
      .first_b(alpha_first_b),
      .second_a(alpha_second_a),
      .second_b(alpha_second_b),
      .init(alpha_acs_init),
      .init_metrics(alpha_init),
      .metrics_in(alpha_metrics_in),
      .metrics_mid(alpha_metrics_mid),
      .metrics(alpha_metrics)
  );

  // alpha_k waits two cycles to meet alpha_k+1 at the LLR stages
  reg [VW-1:0] alpha_source_s7;
  reg [VW-1:0] alpha_source_s8;

  always @(posedge clk) begin
    if (enable) begin
      alpha_source_s7 <= alpha_metrics_in;
      alpha_source_s8 <= alpha_source_s7;
    end
  end

  // LLR stages, lane 0 = step k, lane 1 = step k + 1
  wire llr_valid_0 = alpha_store_token[AT_VALID];
  wire llr_valid_1 = alpha_mid_live;

  tf_map_llr u_llr_0 (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .code(map_code_r),
      .correction(map_correction_r),
      .scale(map_scale_r),
      .in_valid(llr_valid_0),
      .alpha(alpha_source_s8),
      .beta(llr_beta_0),
      .gamma_a(llr_side_0[SIDE_WIDTH-1-:10]),
      .gamma_b(llr_side_0[TW+8+:8]),
      .in_ls(llr_side_0[TW+:8]),
      .in_tag(llr_side_0[TW-1:0]),
      .out_valid(map_out_valid[0]),
      .out_tag(map_out_tag[TW-1:0]),
      .out_extrinsic(map_out_extrinsic[8:0]),
      .out_ls(map_out_ls[7:0]),
      .out_llr(map_out_llr[7:0]),
      .out_hard(map_out_hard[0])
  );

  tf_map_llr u_llr_1 (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .code(map_code_r),
      .correction(map_correction_r),
      .scale(map_scale_r),
      .in_valid(llr_valid_1),
      .alpha(alpha_metrics_mid),
      .beta(llr_beta_1),
      .gamma_a(llr_side_1[SIDE_WIDTH-1-:10]),
      .gamma_b(llr_side_1[TW+8+:8]),
      .in_ls(llr_side_1[TW+:8]),
      .in_tag(llr_side_1[TW-1:0]),
      .out_valid(map_out_valid[1]),
      .out_tag(map_out_tag[2*TW-1:TW]),
      .out_extrinsic(map_out_extrinsic[17:9]),
      .out_ls(map_out_ls[15:8]),
      .out_llr(map_out_llr[15:8]),
      .out_hard(map_out_hard[1])
  );

  assign map_read_valid = map_read_valid_r;
  assign map_read_pair = map_read_pair_r;
  assign map_read_segment = map_read_segment_r;
  assign map_read_step = map_read_step_r;
  assign map_done = map_done_r;
  assign map_busy = map_busy_r;

endmodule
