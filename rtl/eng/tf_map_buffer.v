// Branch inputs of both arrays and the window buffer of the MAP unit. The
// beta side registers the read data of a pair for its array and writes the
// branch words to the buffer, and four cycles later the beta vectors of its
// two steps. The alpha side reads the same words back in its own pairing,
// puts them into lane order and zeros the lanes of idle turns.
module tf_map_buffer (
    input          clk,
    input          rst_n,
    input          enable,
    input          read_live,
    input          read_pair,
    input  [ 15:0] read_ls,
    input  [ 17:0] read_la,
    input  [ 15:0] read_lp,
    input  [ 55:0] read_tag,
    output [  9:0] beta_first_a,
    output [  7:0] beta_first_b,
    output [  9:0] beta_second_a,
    output [  7:0] beta_second_b,
    input          side_write_0,
    input          side_write_1,
    input  [  4:0] side_write_address,
    input          side_read_0,
    input          side_read_1,
    input  [  4:0] side_read_address_0,
    input  [  4:0] side_read_address_1,
    input          side_live,
    input          side_pair,
    input          side_odd,
    output [  9:0] alpha_first_a,
    output [  7:0] alpha_first_b,
    output [  9:0] alpha_second_a,
    output [  7:0] alpha_second_b,
    output [ 53:0] side_late_0,
    output [ 53:0] side_late_1,
    input          beta_write_0,
    input          beta_write_1,
    input  [  4:0] beta_write_address,
    input  [207:0] beta_source,
    input  [207:0] beta_middle,
    input          beta_read_0,
    input          beta_read_1,
    input  [  4:0] beta_read_address_0,
    input  [  4:0] beta_read_address_1,
    input          beta_live,
    input          beta_pair,
    input          beta_odd,
    output [207:0] beta_lane_0,
    output [207:0] beta_lane_1
);

  `include "tf_defs.vh"

  localparam VW = TF_METRIC_VECTOR_WIDTH;
  localparam TW = TF_MAP_TAG_WIDTH;
  localparam SIDE_WIDTH = 10 + 8 + 8 + TW;
  localparam BANK_DEPTH = TF_SHORT_WINDOW_LENGTH / 2;
  localparam BANK_AW = 5;

  // the LLR stages start three cycles after the arrays take their branch inputs
  localparam SIDE_LAG = 3;

  // read data, lane 0 = lower step
  wire [9:0] read_a_0 = {{2{read_ls[7]}}, read_ls[7:0]} + {read_la[8], read_la[8:0]};
  wire [9:0] read_a_1 = {{2{read_ls[15]}}, read_ls[15:8]} + {read_la[17], read_la[17:9]};
  wire [SIDE_WIDTH-1:0] read_side_0 = {read_a_0, read_lp[7:0], read_ls[7:0], read_tag[TW-1:0]};
  wire [SIDE_WIDTH-1:0] read_side_1 = {read_a_1, read_lp[15:8], read_ls[15:8], read_tag[2*TW-1:TW]};

  // beta branch inputs, upper step first
  reg [9:0] buffer_first_a;
  reg [7:0] buffer_first_b;
  reg [9:0] buffer_second_a;
  reg [7:0] buffer_second_b;

  // We load zeros in idle cycles so that the slots of an idle segment compute
  // on known values. Otherwise a netlist run from X state sees X in the hold
  // logic that the synthesized ACS and LLR flops share with their neighbours.
  always @(posedge clk) begin
    if (enable) begin
      if (!read_live) begin
        buffer_first_a  <= 10'd0;
        buffer_first_b  <= 8'd0;
        buffer_second_a <= 10'd0;
        buffer_second_b <= 8'd0;
      end else if (read_pair) begin
        buffer_first_a  <= read_a_1;
        buffer_first_b  <= read_lp[15:8];
        buffer_second_a <= read_a_0;
        buffer_second_b <= read_lp[7:0];
      end else begin
        buffer_first_a  <= read_a_0;
        buffer_first_b  <= read_lp[7:0];
        buffer_second_a <= 10'd0;
        buffer_second_b <= 8'd0;
      end
    end
  end

  // branch banks
  wire [SIDE_WIDTH-1:0] buffer_side_0;
  wire [SIDE_WIDTH-1:0] buffer_side_1;

  tf_ram_1r1w #(
      .WIDTH(SIDE_WIDTH),
      .DEPTH(BANK_DEPTH),
      .ADDR_WIDTH(BANK_AW),
      .FORCE_MACRO(1)
  ) u_side_bank_0 (
      .clk(clk),
      .rst_n(rst_n),
      .write_enable(side_write_0),
      .write_address(side_write_address),
      .write_data(read_pair ? read_side_1 : read_side_0),
      .read_enable(side_read_0),
      .read_address(side_read_address_0),
      .read_data(buffer_side_0)
  );

  tf_ram_1r1w #(
      .WIDTH(SIDE_WIDTH),
      .DEPTH(BANK_DEPTH),
      .ADDR_WIDTH(BANK_AW),
      .FORCE_MACRO(1)
  ) u_side_bank_1 (
      .clk(clk),
      .rst_n(rst_n),
      .write_enable(side_write_1),
      .write_address(side_write_address),
      .write_data(read_side_0),
      .read_enable(side_read_1),
      .read_address(side_read_address_1),
      .read_data(buffer_side_1)
  );

  // Lane order. In an even window the lower step of an alpha pair is the beta
  // side's second one (bank 1), in an odd window its first one (bank 0).
  wire [SIDE_WIDTH-1:0] buffer_side_lower = side_odd ? buffer_side_0 : buffer_side_1;
  wire [SIDE_WIDTH-1:0] buffer_side_upper = side_odd ? buffer_side_1 : buffer_side_0;

  reg [SIDE_WIDTH-1:0] buffer_lane_0[0:SIDE_LAG];
  reg [SIDE_WIDTH-1:0] buffer_lane_1[0:SIDE_LAG];

  integer stage;

  always @(posedge clk) begin
    if (enable) begin
      buffer_lane_0[0] <= side_live ? buffer_side_lower : {SIDE_WIDTH{1'b0}};
      buffer_lane_1[0] <= (side_live && side_pair) ? buffer_side_upper : {SIDE_WIDTH{1'b0}};
      for (stage = 1; stage <= SIDE_LAG; stage = stage + 1) begin
        buffer_lane_0[stage] <= buffer_lane_0[stage-1];
        buffer_lane_1[stage] <= buffer_lane_1[stage-1];
      end
    end
  end

  // Bank 0 takes the source vector of a pair, which waits two cycles for
  // metrics_mid so that both beta banks share one write time.
  reg [VW-1:0] buffer_source_1;
  reg [VW-1:0] buffer_source_2;

  always @(posedge clk) begin
    if (enable) begin
      buffer_source_1 <= beta_source;
      buffer_source_2 <= buffer_source_1;
    end
  end

  // beta banks
  wire [VW-1:0] buffer_beta_0;
  wire [VW-1:0] buffer_beta_1;

  tf_ram_1r1w #(
      .WIDTH(VW),
      .DEPTH(BANK_DEPTH),
      .ADDR_WIDTH(BANK_AW)
  ) u_beta_bank_0 (
      .clk(clk),
      .rst_n(rst_n),
      .write_enable(beta_write_0),
      .write_address(beta_write_address),
      .write_data(buffer_source_2),
      .read_enable(beta_read_0),
      .read_address(beta_read_address_0),
      .read_data(buffer_beta_0)
  );

  tf_ram_1r1w #(
      .WIDTH(VW),
      .DEPTH(BANK_DEPTH),
      .ADDR_WIDTH(BANK_AW)
  ) u_beta_bank_1 (
      .clk(clk),
      .rst_n(rst_n),
      .write_enable(beta_write_1),
      .write_address(beta_write_address),
      .write_data(beta_middle),
      .read_enable(beta_read_1),
      .read_address(beta_read_address_1),
      .read_data(buffer_beta_1)
  );

  wire [VW-1:0] buffer_beta_lower = beta_odd ? buffer_beta_0 : buffer_beta_1;
  wire [VW-1:0] buffer_beta_upper = beta_odd ? buffer_beta_1 : buffer_beta_0;

  assign beta_first_a = buffer_first_a;
  assign beta_first_b = buffer_first_b;
  assign beta_second_a = buffer_second_a;
  assign beta_second_b = buffer_second_b;
  assign alpha_first_a = buffer_lane_0[0][SIDE_WIDTH-1-:10];
  assign alpha_first_b = buffer_lane_0[0][TW+8+:8];
  assign alpha_second_a = buffer_lane_1[0][SIDE_WIDTH-1-:10];
  assign alpha_second_b = buffer_lane_1[0][TW+8+:8];
  assign side_late_0 = buffer_lane_0[SIDE_LAG];
  assign side_late_1 = buffer_lane_1[SIDE_LAG];
  assign beta_lane_0 = beta_live ? buffer_beta_lower : {VW{1'b0}};
  assign beta_lane_1 = (beta_live && beta_pair) ? buffer_beta_upper : {VW{1'b0}};

endmodule
