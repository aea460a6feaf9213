// Interleaver of an engine, with the extrinsic memory, the read crossbar, the
// write network and the permutation tables. All eight units read the same
// local address in every cycle (natural step t, the QPP address of step t, or
// their own bank at t in table mode), so only the read data is switched.
// Writes go through one FIFO per bank, which also carries the hard decisions
// and LLRs of interleaved half-iterations to their natural positions.
module tf_ilv #(
    parameter STALL_DELAY = 1
) (
    input clk,
    input rst_n,
    input stall,

    // half-iteration settings
    input        ilv_start,
    input        ilv_decoder,
    input        ilv_mode,
    input [10:0] ilv_length,
    input [13:0] ilv_k,
    input [13:0] ilv_f1,
    input [13:0] ilv_f2,
    input        ilv_table_set,
    input        ilv_read_copy,
    input        ilv_check,

    // reads of the MAP units, steps t and t + 1
    input          read_valid,
    input          read_pair,
    // the step alone decides every address
    /* verilator lint_off UNUSEDSIGNAL */
    input          read_segment,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [ 10:0] read_step,
    output [143:0] ilv_read_la,
    output [127:0] ilv_read_ls,
    output [447:0] ilv_read_tag,

    // MAP outputs, lane 2u + l
    input  [ 15:0] write_valid,
    input  [447:0] write_tag,
    input  [143:0] write_extrinsic,
    input  [127:0] write_ls,
    input  [ 15:0] write_hard,
    input  [127:0] write_llr,
    output         ilv_stall_request,

    // natural-order results, per half-bank 2b + h
    output [ 15:0] ilv_result_valid,
    output [175:0] ilv_result_address,
    output [ 15:0] ilv_result_hard,
    output [127:0] ilv_result_llr,

    output ilv_idle,
    output ilv_perm_error,

    // table sets
    input          table_load_valid,
    input  [743:0] table_load_job,
    input  [  1:0] table_load_held,
    output         ilv_table_ready,
    output         ilv_table_error,
    output [  3:0] ilv_table_status,
    output         ilv_table_load_set,
    input          invalidate_valid,
    input  [  2:0] invalidate_queue,
    input  [ 39:0] invalidate_address,
    input  [ 13:0] invalidate_k,
    input          invalidate_all_of_queue,

    // table loader DMA client
    output         table_rd_req_valid,
    input          table_rd_req_ready,
    output [  2:0] table_rd_req_queue,
    output         table_rd_req_region,
    output [ 39:0] table_rd_req_addr,
    output [ 11:0] table_rd_req_beats,
    input          table_rd_valid,
    output         table_rd_ready,
    input  [255:0] table_rd_data,
    input          table_rd_last,
    input  [  1:0] table_rd_status,

    input [7:0] qm_abort_mask
);

  `include "tf_defs.vh"

  localparam UNITS = TF_MAP_UNITS;
  localparam BANK_WIDTH = TF_POSITION_WIDTH - TF_SUBBLOCK_ADDR_WIDTH;
  localparam ADDR_WIDTH = TF_SUBBLOCK_ADDR_WIDTH;
  localparam POSITION_WIDTH = TF_POSITION_WIDTH;
  localparam TAG_WIDTH = TF_MAP_TAG_WIDTH;
  localparam EXT_WIDTH = TF_EXT_WIDTH;
  localparam LLR_WIDTH = TF_LLR_WIDTH;
  localparam WORD_WIDTH = EXT_WIDTH + LLR_WIDTH;
  localparam ENTRY_WIDTH = ADDR_WIDTH + WORD_WIDTH + 2 + LLR_WIDTH;
  localparam NET_DEPTH = 32;

  // The MAP units can deliver one entry per unit in every cycle until the
  // stall reaches them, so a FIFO must keep room for eight entries per cycle
  // of that delay plus the cycle in which the request is formed.
  localparam NET_ROOM = UNITS * (1 + STALL_DELAY);

  // settings
  reg                             ilv_decoder_q;
  reg                             ilv_mode_q;
  reg                             ilv_table_set_q;
  reg                             ilv_read_copy_q;
  reg                             ilv_check_q;
  reg                             ilv_perm_error_q;

  // read pipeline
  reg                             read_valid_s1;
  reg  [          ADDR_WIDTH-1:0] read_step_s1;
  reg                             read_valid_s2;
  reg  [    UNITS*BANK_WIDTH-1:0] read_source_s2;
  reg  [     UNITS*TAG_WIDTH-1:0] read_tag_s2;
  reg  [     UNITS*EXT_WIDTH-1:0] read_la_q;
  reg  [     UNITS*LLR_WIDTH-1:0] read_ls_q;
  reg  [     UNITS*TAG_WIDTH-1:0] read_tag_q;

  // direct results of natural half-iterations
  reg  [               UNITS-1:0] direct_valid;
  reg  [    UNITS*ADDR_WIDTH-1:0] direct_address;
  reg  [               UNITS-1:0] direct_hard;
  reg  [     UNITS*LLR_WIDTH-1:0] direct_llr;

  wire                            read_enable;
  wire                            qpp_interleaved;
  wire                            table_interleaved;
  wire                            qpp_ready;
  wire                            qpp_permutes;
  wire [          BANK_WIDTH-1:0] qpp_bank;
  wire [          ADDR_WIDTH-1:0] qpp_address;
  wire [    UNITS*BANK_WIDTH-1:0] qpp_offset_even;
  wire [    UNITS*BANK_WIDTH-1:0] qpp_offset_odd;
  wire [UNITS*POSITION_WIDTH-1:0] table_position;
  wire [          ADDR_WIDTH-1:0] memory_read_address;
  wire [    UNITS*WORD_WIDTH-1:0] memory_read_data;
  wire [               UNITS-1:0] net_in_valid;
  wire [    UNITS*BANK_WIDTH-1:0] net_in_bank;
  wire [   UNITS*ENTRY_WIDTH-1:0] net_in_data;
  wire [               UNITS-1:0] net_out_valid;
  wire [   UNITS*ENTRY_WIDTH-1:0] net_out_data;
  wire                            net_room;
  wire                            net_empty;
  wire                            qpp_wait;

  assign read_enable = !stall;
  assign qpp_interleaved = (ilv_mode_q == TF_ILV_QPP) && ilv_decoder_q;
  assign table_interleaved = (ilv_mode_q == TF_ILV_TABLE);

  // settings, held for the half-iteration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ilv_decoder_q    <= 1'b0;
      ilv_mode_q       <= TF_ILV_QPP;
      ilv_table_set_q  <= 1'b0;
      ilv_read_copy_q  <= 1'b0;
      ilv_check_q      <= 1'b0;
      ilv_perm_error_q <= 1'b0;
    end else if (ilv_start) begin
      ilv_decoder_q    <= ilv_decoder;
      ilv_mode_q       <= ilv_mode;
      ilv_table_set_q  <= ilv_table_set;
      ilv_read_copy_q  <= ilv_read_copy;
      ilv_check_q      <= ilv_check;
      ilv_perm_error_q <= 1'b0;
    end else if (ilv_check_q && qpp_interleaved && qpp_ready && !qpp_permutes) begin
      ilv_perm_error_q <= 1'b1;
    end
  end

  assign ilv_perm_error = ilv_perm_error_q;

  // QPP positions
  tf_ilv_qpp u_qpp (
      .clk             (clk),
      .rst_n           (rst_n),
      .qpp_request     (ilv_start && (ilv_mode == TF_ILV_QPP)),
      .qpp_k           (ilv_k),
      .qpp_f1          (ilv_f1),
      .qpp_f2          (ilv_f2),
      .qpp_length      (ilv_length),
      .qpp_ready       (qpp_ready),
      .qpp_permutes    (qpp_permutes),
      .qpp_read_enable (read_enable && read_valid && qpp_interleaved),
      .qpp_read_step   (read_step),
      .qpp_read_bank   (qpp_bank),
      .qpp_read_address(qpp_address),
      .qpp_offset_even (qpp_offset_even),
      .qpp_offset_odd  (qpp_offset_odd)
  );

  // We hold off the reads of an interleaved QPP half-iteration until the
  // table is complete. The table is built during the first natural
  // half-iteration of the job, so this only matters when that one took fewer
  // than M cycles. The request is raised already in the start cycle because
  // the engine registers it.
  assign qpp_wait = (qpp_interleaved && !qpp_ready) ||
      (ilv_start && (ilv_mode == TF_ILV_QPP) && ilv_decoder && !qpp_ready);
  assign ilv_stall_request = !net_room || qpp_wait;

  // table sets and their loader
  tf_ilv_load u_load (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .table_load_valid       (table_load_valid),
      .table_load_job         (table_load_job),
      .table_load_held        (table_load_held),
      .ilv_table_ready        (ilv_table_ready),
      .ilv_table_error        (ilv_table_error),
      .ilv_table_status       (ilv_table_status),
      .ilv_table_load_set     (ilv_table_load_set),
      .invalidate_valid       (invalidate_valid),
      .invalidate_queue       (invalidate_queue),
      .invalidate_address     (invalidate_address),
      .invalidate_k           (invalidate_k),
      .invalidate_all_of_queue(invalidate_all_of_queue),
      .table_rd_req_valid     (table_rd_req_valid),
      .table_rd_req_ready     (table_rd_req_ready),
      .table_rd_req_queue     (table_rd_req_queue),
      .table_rd_req_region    (table_rd_req_region),
      .table_rd_req_addr      (table_rd_req_addr),
      .table_rd_req_beats     (table_rd_req_beats),
      .table_rd_valid         (table_rd_valid),
      .table_rd_ready         (table_rd_ready),
      .table_rd_data          (table_rd_data),
      .table_rd_last          (table_rd_last),
      .table_rd_status        (table_rd_status),
      .qm_abort_mask          (qm_abort_mask),
      .table_read_enable      (read_enable && read_valid && table_interleaved),
      .table_read_set         (ilv_table_set_q),
      .table_read_inverse     (!ilv_decoder_q),
      .table_read_step        (read_step),
      .table_read_position    (table_position)
  );

  // read stage 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_valid_s2 <= 1'b0;
    end else if (read_enable) begin
      read_valid_s1 <= read_valid;
      read_valid_s2 <= read_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (read_enable && read_valid) begin
      read_step_s1 <= read_step;
    end
  end

  assign memory_read_address = qpp_interleaved ? qpp_address : read_step_s1;

  genvar unit;
  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_unit
      localparam [BANK_WIDTH-1:0] UNIT_INDEX = unit;
      wire [    BANK_WIDTH-1:0] offset;
      wire [    BANK_WIDTH-1:0] qpp_unit_bank;
      wire [POSITION_WIDTH-1:0] natural_position;
      wire [POSITION_WIDTH-1:0] own_table_position;
      reg  [    BANK_WIDTH-1:0] source;
      reg  [     TAG_WIDTH-1:0] tag;
      wire [    BANK_WIDTH-1:0] source_s2;
      // the natural bank of a direct result is the unit's own
      /* verilator lint_off UNUSEDSIGNAL */
      wire [     TAG_WIDTH-1:0] write_unit_tag;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [    ADDR_WIDTH-1:0] write_address;
      wire                      write_result;

      assign offset = read_step_s1[0] ? qpp_offset_odd[unit*BANK_WIDTH+:BANK_WIDTH] :
          qpp_offset_even[unit*BANK_WIDTH+:BANK_WIDTH];
      assign qpp_unit_bank = qpp_bank + offset;
      assign natural_position = {UNIT_INDEX, read_step_s1};
      assign own_table_position = table_position[unit*POSITION_WIDTH+:POSITION_WIDTH];

      // source bank and tag
      always @(*) begin
        source = UNIT_INDEX;
        tag    = {natural_position, natural_position};
        if (ilv_mode_q == TF_ILV_QPP) begin
          if (ilv_decoder_q) begin
            source = qpp_unit_bank;
            tag    = {qpp_unit_bank, qpp_address, qpp_unit_bank, qpp_address};
          end
        end else if (ilv_decoder_q) begin
          tag = {own_table_position, own_table_position};
        end else begin
          tag = {natural_position, own_table_position};
        end
      end

      always @(posedge clk) begin
        if (read_enable) begin
          read_source_s2[unit*BANK_WIDTH+:BANK_WIDTH] <= source;
          read_tag_s2[unit*TAG_WIDTH+:TAG_WIDTH] <= tag;
        end
      end

      // extrinsic memory copies
      wire [WORD_WIDTH-1:0] copy_read_data[0:1];
      wire [ENTRY_WIDTH-1:0] entry = net_out_data[unit*ENTRY_WIDTH+:ENTRY_WIDTH];
      wire [ADDR_WIDTH-1:0] entry_address = entry[ENTRY_WIDTH-1-:ADDR_WIDTH];
      wire [WORD_WIDTH-1:0] entry_word = entry[LLR_WIDTH+2+:WORD_WIDTH];

      genvar copy;
      for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
        wire copy_read = read_enable && read_valid_s1 && (ilv_read_copy_q == copy);
        wire copy_write = net_out_valid[unit] && (ilv_read_copy_q != copy);

        tf_ram_1rw #(
            .WIDTH     (WORD_WIDTH),
            .DEPTH     (TF_SUBBLOCK_MAX),
            .ADDR_WIDTH(ADDR_WIDTH)
        ) u_memory (
            .clk         (clk),
            .rst_n       (rst_n),
            .enable      (copy_read || copy_write),
            .write_enable(copy_write),
            .address     (copy_write ? entry_address : memory_read_address),
            .write_data  (entry_word),
            .read_data   (copy_read_data[copy])
        );
      end

      assign memory_read_data[unit*WORD_WIDTH+:WORD_WIDTH] = copy_read_data[ilv_read_copy_q];

      // read stage 2, crossbar
      assign source_s2 = read_source_s2[unit*BANK_WIDTH+:BANK_WIDTH];

      always @(posedge clk) begin
        if (read_enable && read_valid_s2) begin
          read_la_q[unit*EXT_WIDTH+:EXT_WIDTH] <=
              memory_read_data[source_s2*WORD_WIDTH+LLR_WIDTH+:EXT_WIDTH];
          read_ls_q[unit*LLR_WIDTH+:LLR_WIDTH] <= memory_read_data[source_s2*WORD_WIDTH+:LLR_WIDTH];
          read_tag_q[unit*TAG_WIDTH+:TAG_WIDTH] <= read_tag_s2[unit*TAG_WIDTH+:TAG_WIDTH];
        end
      end

      // writes
      assign write_unit_tag = write_tag[unit*TAG_WIDTH+:TAG_WIDTH];
      assign write_address = write_unit_tag[ADDR_WIDTH-1:0];
      assign write_result = ilv_decoder_q;
      assign net_in_valid[unit] = write_valid[unit] && !stall;
      assign net_in_bank[unit*BANK_WIDTH+:BANK_WIDTH] = write_unit_tag[POSITION_WIDTH-1:ADDR_WIDTH];
      assign net_in_data[unit*ENTRY_WIDTH+:ENTRY_WIDTH] = {
        write_address,
        write_extrinsic[unit*EXT_WIDTH+:EXT_WIDTH],
        write_ls[unit*LLR_WIDTH+:LLR_WIDTH],
        write_result,
        write_hard[unit],
        write_llr[unit*LLR_WIDTH+:LLR_WIDTH]
      };

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          direct_valid[unit] <= 1'b0;
        end else begin
          direct_valid[unit] <= write_valid[unit] && !stall && !ilv_decoder_q;
        end
      end

      always @(posedge clk) begin
        direct_address[unit*ADDR_WIDTH+:ADDR_WIDTH] <=
            write_unit_tag[POSITION_WIDTH+ADDR_WIDTH-1:POSITION_WIDTH];
        direct_hard[unit] <= write_hard[unit];
        direct_llr[unit*LLR_WIDTH+:LLR_WIDTH] <= write_llr[unit*LLR_WIDTH+:LLR_WIDTH];
      end

      // results per bank
      wire entry_result = net_out_valid[unit] && entry[LLR_WIDTH+1];

      assign ilv_result_valid[unit] = direct_valid[unit] || entry_result;
      assign ilv_result_address[unit*ADDR_WIDTH+:ADDR_WIDTH] = entry_result ? entry_address :
          direct_address[unit*ADDR_WIDTH+:ADDR_WIDTH];
      assign ilv_result_hard[unit] = entry_result ? entry[LLR_WIDTH] : direct_hard[unit];
      assign ilv_result_llr[unit*LLR_WIDTH+:LLR_WIDTH] = entry_result ? entry[LLR_WIDTH-1:0] :
          direct_llr[unit*LLR_WIDTH+:LLR_WIDTH];
    end
  endgenerate

  assign ilv_read_la  = read_la_q;
  assign ilv_read_ls  = read_ls_q;
  assign ilv_read_tag = read_tag_q;

  // write network
  tf_ilv_net #(
      .LANES     (UNITS),
      .BANKS     (UNITS),
      .BANK_WIDTH(BANK_WIDTH),
      .WIDTH     (ENTRY_WIDTH),
      .DEPTH     (NET_DEPTH),
      .ROOM      (NET_ROOM)
  ) u_net (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (net_in_valid),
      .in_bank  (net_in_bank),
      .in_data  (net_in_data),
      .out_valid(net_out_valid),
      .out_data (net_out_data),
      .net_room (net_room),
      .net_empty(net_empty)
  );

  assign ilv_idle = net_empty && !(|direct_valid);

endmodule
