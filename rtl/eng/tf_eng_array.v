// Eight MAP units in lockstep, chained by their alpha and beta vectors, with
// the common stall and the read path. The request of unit 0 serves all eight,
// and it names step t alone or the pair t and t + 1. The slot RAMs give Ls and
// Lp of both steps, and the data from tf_ilv joins Lp in the last register
// stage, four unstalled cycles after the request. Lane l of unit u is index
// 2u + l on every bus.
module tf_eng_array (
    input clk,
    input rst_n,

    // half-iteration settings
    input         itc_half_start,
    input [  4:0] itc_half,
    input         seq_slot,
    input         eng_code,
    input [  1:0] eng_correction,
    input [  4:0] eng_scale,
    input [ 10:0] eng_length,
    input [207:0] eng_tail_beta_1,
    input [207:0] eng_tail_beta_2,

    // slot loads
    input          load_valid,
    input          load_slot,
    input  [  2:0] load_bank,
    input  [  7:0] load_word,
    input  [191:0] load_data,
    input          load_tail_valid,
    input  [ 95:0] load_tail_data,
    output [ 95:0] slot_tail_0,
    output [ 95:0] slot_tail_1,

    // stall and read requests
    input          ilv_stall_request,
    output         stall,
    output [  7:0] map_read_valid,
    output [  7:0] map_read_pair,
    output [  7:0] map_read_segment,
    output [ 87:0] map_read_step,
    output         read_valid,
    output         read_pair,
    output         read_segment,
    output [ 10:0] read_step,
    input  [143:0] ilv_read_la,
    input  [127:0] ilv_read_ls,
    input  [447:0] ilv_read_tag,

    // unit outputs
    output [ 15:0] map_out_valid,
    output [447:0] map_out_tag,
    output [143:0] map_out_extrinsic,
    output [127:0] map_out_ls,
    output [127:0] map_out_llr,
    output [ 15:0] map_out_hard,
    output [  7:0] map_done,
    output [  7:0] map_busy
);

  `include "tf_defs.vh"

  localparam UNITS = TF_MAP_UNITS;
  localparam VW = TF_METRIC_VECTOR_WIDTH;
  localparam TAG = TF_MAP_TAG_WIDTH;
  localparam LANES = 2;
  localparam LS = LANES * TF_LLR_WIDTH;
  localparam LA = LANES * TF_EXT_WIDTH;
  localparam TAGS = LANES * TAG;

  // MAP units, common request and stall

  // chain ends unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  UNITS*VW-1:0] map_alpha_out;
  wire [  UNITS*VW-1:0] map_beta_out;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  UNITS*VW-1:0] map_alpha_in;
  wire [  UNITS*VW-1:0] map_beta_in;

  reg  [  UNITS*LS-1:0] eng_read_ls_s4;
  reg  [  UNITS*LA-1:0] eng_read_la_s4;
  reg  [  UNITS*LS-1:0] eng_read_lp_s4;
  reg  [UNITS*TAGS-1:0] eng_read_tag_s4;

  wire                  half_decoder = ~itc_half[0];
  wire                  half_first_pass = (itc_half <= 5'd2);
  wire                  half_first = (itc_half == 5'd1);

  assign read_valid = map_read_valid[0];
  assign read_pair = map_read_pair[0];
  assign read_segment = map_read_segment[0];
  assign read_step = map_read_step[10:0];

  // We register the stall because it gates every flop of the eight units.
  // tf_ilv keeps room in its FIFOs for the extra cycle of writes.
  reg eng_stall;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_stall <= 1'b0;
    end else begin
      eng_stall <= ilv_stall_request;
    end
  end

  assign stall = eng_stall;

  genvar unit;
  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_unit
      if (unit == 0) begin : g_first
        assign map_alpha_in[0+:VW] = {VW{1'b0}};
      end else begin : g_chain
        assign map_alpha_in[VW*unit+:VW] = map_alpha_out[VW*(unit-1)+:VW];
      end
      if (unit == UNITS - 1) begin : g_last
        assign map_beta_in[VW*unit+:VW] = half_decoder ? eng_tail_beta_2 : eng_tail_beta_1;
      end else begin : g_chain_beta
        assign map_beta_in[VW*unit+:VW] = map_beta_out[VW*(unit+1)+:VW];
      end

      tf_map u_map (
          .clk              (clk),
          .rst_n            (rst_n),
          .map_start        (itc_half_start),
          .map_decoder      (half_decoder),
          .map_first_pass   (half_first_pass),
          .map_code         (eng_code),
          .map_correction   (eng_correction),
          .map_scale        (eng_scale),
          .map_length       (eng_length),
          .map_unit_first   ((unit == 0) ? 1'b1 : 1'b0),
          .map_alpha_in     (map_alpha_in[VW*unit+:VW]),
          .map_alpha_out    (map_alpha_out[VW*unit+:VW]),
          .map_beta_in      (map_beta_in[VW*unit+:VW]),
          .map_beta_out     (map_beta_out[VW*unit+:VW]),
          .stall            (stall),
          .map_read_valid   (map_read_valid[unit]),
          .map_read_pair    (map_read_pair[unit]),
          .map_read_segment (map_read_segment[unit]),
          .map_read_step    (map_read_step[11*unit+:11]),
          .map_read_ls      (eng_read_ls_s4[LS*unit+:LS]),
          .map_read_la      (eng_read_la_s4[LA*unit+:LA]),
          .map_read_lp      (eng_read_lp_s4[LS*unit+:LS]),
          .map_read_tag     (eng_read_tag_s4[TAGS*unit+:TAGS]),
          .map_out_valid    (map_out_valid[LANES*unit+:LANES]),
          .map_out_tag      (map_out_tag[TAGS*unit+:TAGS]),
          .map_out_extrinsic(map_out_extrinsic[LA*unit+:LA]),
          .map_out_ls       (map_out_ls[LS*unit+:LS]),
          .map_out_llr      (map_out_llr[LS*unit+:LS]),
          .map_out_hard     (map_out_hard[LANES*unit+:LANES]),
          .map_done         (map_done[unit]),
          .map_busy         (map_busy[unit])
      );
    end
  endgenerate

  // read path

  wire [UNITS*LS-1:0] slot_ls_s2;
  wire [UNITS*LS-1:0] slot_lp_s2;
  reg  [UNITS*LS-1:0] slot_ls_s3;
  reg  [UNITS*LS-1:0] slot_lp_s3;

  tf_eng_slots u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .load_valid     (load_valid),
      .load_slot      (load_slot),
      .load_bank      (load_bank),
      .load_word      (load_word),
      .load_data      (load_data),
      .load_tail_valid(load_tail_valid),
      .load_tail_data (load_tail_data),
      .slot_tail_0    (slot_tail_0),
      .slot_tail_1    (slot_tail_1),
      .stall          (stall),
      .read_slot      (seq_slot),
      .read_decoder   (half_decoder),
      .read_valid     (read_valid),
      .read_pair      (read_pair),
      .read_segment   (read_segment),
      .read_step      (read_step),
      .slot_ls_s2     (slot_ls_s2),
      .slot_lp_s2     (slot_lp_s2)
  );

  always @(posedge clk) begin
    if (!stall) begin
      slot_ls_s3 <= slot_ls_s2;
      slot_lp_s3 <= slot_lp_s2;
      eng_read_lp_s4 <= slot_lp_s3;
      eng_read_tag_s4 <= ilv_read_tag;
      eng_read_ls_s4 <= half_first ? slot_ls_s3 : ilv_read_ls;
      eng_read_la_s4 <= half_first ? {(UNITS * LA) {1'b0}} : ilv_read_la;
    end
  end

endmodule
