// Interleaver of an engine, with the extrinsic memory, the read crossbar, the
// write network and the permutation tables. Every bank is split into an even
// and an odd half, and all eight units read steps t and t + 1 at the same
// local addresses (natural, QPP or their own bank in table mode), so each
// half reads one common address and only the data is switched. Writes go
// through one FIFO per half-bank, which also brings the hard decisions and
// LLRs of interleaved half-iterations to their natural positions. With an odd
// M the two QPP addresses of a pair can fall on one half, so we pace such
// half-iterations and read the second step in the stalled cycle that follows.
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
    output ilv_perm_known,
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
  localparam LANES = 2 * UNITS;
  localparam HALVES = 2 * UNITS;
  localparam BANK_WIDTH = TF_POSITION_WIDTH - TF_SUBBLOCK_ADDR_WIDTH;
  localparam HALF_BANK_WIDTH = BANK_WIDTH + 1;
  localparam ADDR_WIDTH = TF_SUBBLOCK_ADDR_WIDTH;
  localparam HALF_ADDR_WIDTH = ADDR_WIDTH - 1;
  localparam HALF_DEPTH = (TF_SUBBLOCK_MAX + 1) / 2;
  localparam POSITION_WIDTH = TF_POSITION_WIDTH;
  localparam TAG_WIDTH = TF_MAP_TAG_WIDTH;
  localparam EXT_WIDTH = TF_EXT_WIDTH;
  localparam LLR_WIDTH = TF_LLR_WIDTH;
  localparam WORD_WIDTH = EXT_WIDTH + LLR_WIDTH;
  localparam ENTRY_WIDTH = HALF_ADDR_WIDTH + WORD_WIDTH + 2 + LLR_WIDTH;
  localparam [ADDR_WIDTH-1:0] STEP_ONE = 1;

  // The MAP units can deliver sixteen entries in every unstalled cycle, and
  // a request formed in cycle c stops them from cycle c + 1 + STALL_DELAY, so
  // a FIFO must keep room for sixteen entries per cycle of that delay plus
  // the cycle in which the request is formed. Another sixteen entries keep
  // the FIFO from running dry while the stall is lifted.
  localparam NET_ROOM = LANES * (1 + STALL_DELAY);
  localparam NET_DEPTH = NET_ROOM + LANES;

  // settings
  reg                                 ilv_decoder_q;
  reg                                 ilv_mode_q;
  reg                                 ilv_table_set_q;
  reg                                 ilv_read_copy_q;
  reg                                 ilv_check_q;
  reg                                 ilv_paced_q;
  reg                                 ilv_perm_known_q;
  reg                                 ilv_perm_error_q;

  // read pipeline
  reg                                 read_valid_s1;
  reg                                 read_pair_s1;
  reg  [              ADDR_WIDTH-1:0] read_step_s1;
  reg                                 read_valid_s2;
  reg  [                         1:0] read_half_s2;
  reg  [        LANES*BANK_WIDTH-1:0] read_source_s2;
  reg  [         LANES*TAG_WIDTH-1:0] read_tag_s2;
  reg  [         LANES*EXT_WIDTH-1:0] read_la_q;
  reg  [         LANES*LLR_WIDTH-1:0] read_ls_q;
  reg  [         LANES*TAG_WIDTH-1:0] read_tag_q;

  // second read of a paced pair, and the first step's words held meanwhile
  reg                                 read_capture;
  reg                                 read_second;
  reg  [         HALF_ADDR_WIDTH-1:0] read_second_address;
  reg  [        UNITS*WORD_WIDTH-1:0] read_held_word;

  // direct results of natural half-iterations, per half-bank
  reg  [                  HALVES-1:0] direct_valid;
  reg  [       HALVES*ADDR_WIDTH-1:0] direct_address;
  reg  [                  HALVES-1:0] direct_hard;
  reg  [        HALVES*LLR_WIDTH-1:0] direct_llr;

  wire                                read_enable;
  wire                                read_advance;
  wire                                paced;
  wire                                qpp_interleaved;
  wire                                table_interleaved;
  wire                                qpp_ready;
  wire                                qpp_built;
  wire                                qpp_permutes;
  wire [        2*POSITION_WIDTH-1:0] qpp_position;
  wire [        UNITS*BANK_WIDTH-1:0] qpp_offset_even;
  wire [        UNITS*BANK_WIDTH-1:0] qpp_offset_odd;
  wire [    LANES*POSITION_WIDTH-1:0] table_position;
  wire [              ADDR_WIDTH-1:0] lane_address        [0:1];
  wire [                         1:0] lane_half;
  wire [                         1:0] half_read;
  wire [         HALF_ADDR_WIDTH-1:0] half_read_address   [0:1];
  wire [       HALVES*WORD_WIDTH-1:0] half_read_data;
  wire [        UNITS*WORD_WIDTH-1:0] lane_word           [0:1];
  wire [                2*HALVES-1:0] memory_enable;
  wire [                2*HALVES-1:0] memory_write;
  wire [2*HALVES*HALF_ADDR_WIDTH-1:0] memory_address;
  // source bank and address of every read, for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        LANES*BANK_WIDTH-1:0] read_source;
  wire [        LANES*ADDR_WIDTH-1:0] read_address;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                   LANES-1:0] net_in_valid;
  wire [   LANES*HALF_BANK_WIDTH-1:0] net_in_bank;
  wire [       LANES*ENTRY_WIDTH-1:0] net_in_data;
  wire [                  HALVES-1:0] net_out_valid;
  wire [      HALVES*ENTRY_WIDTH-1:0] net_out_data;
  wire                                net_room;
  wire                                net_empty;
  wire                                qpp_wait;
  wire                                pace_request;

  assign read_enable = !stall;
  assign read_advance = read_enable && read_valid_s1;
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
      ilv_paced_q      <= 1'b0;
      ilv_perm_known_q <= 1'b0;
      ilv_perm_error_q <= 1'b0;
    end else if (ilv_start) begin
      ilv_decoder_q    <= ilv_decoder;
      ilv_mode_q       <= ilv_mode;
      ilv_table_set_q  <= ilv_table_set;
      ilv_read_copy_q  <= ilv_read_copy;
      ilv_check_q      <= ilv_check;
      ilv_paced_q      <= (ilv_mode == TF_ILV_QPP) && ilv_decoder && ilv_length[0];
      ilv_perm_known_q <= 1'b0;
      ilv_perm_error_q <= 1'b0;
    end else if (ilv_check_q && (ilv_mode_q == TF_ILV_QPP) && qpp_ready) begin
      ilv_perm_known_q <= 1'b1;
      ilv_perm_error_q <= !qpp_permutes;
    end
  end

  // From the cycle after the start the QPP tables belong to the pair of this
  // half-iteration, so a ready table gives its verdict in any half.
  assign ilv_perm_known = ilv_perm_known_q;
  assign ilv_perm_error = ilv_perm_error_q;

  // QPP positions
  tf_ilv_qpp u_qpp (
      .clk              (clk),
      .rst_n            (rst_n),
      .qpp_request      (ilv_start && (ilv_mode == TF_ILV_QPP)),
      .qpp_k            (ilv_k),
      .qpp_f1           (ilv_f1),
      .qpp_f2           (ilv_f2),
      .qpp_length       (ilv_length),
      .qpp_ready        (qpp_ready),
      .qpp_built        (qpp_built),
      .qpp_permutes     (qpp_permutes),
      .qpp_read_enable  (read_enable && read_valid && qpp_interleaved),
      .qpp_read_pair    (read_pair),
      .qpp_read_step    (read_step),
      .qpp_read_position(qpp_position),
      .qpp_offset_even  (qpp_offset_even),
      .qpp_offset_odd   (qpp_offset_odd)
  );

  // We hold off the reads of an interleaved QPP half-iteration until the
  // table is complete. The table is built during the first natural
  // half-iteration of the job, so this only matters when that one took fewer
  // than M / 2 cycles. The request is raised already in the start cycle
  // because the engine registers it. In that cycle the ready flag can still
  // show the table of the old pair, so the start asks unless its own pair is
  // built.
  assign qpp_wait = (qpp_interleaved && !qpp_ready) ||
      (ilv_start && (ilv_mode == TF_ILV_QPP) && ilv_decoder && !qpp_built);

  // A paced half-iteration asks for a stall after every unstalled cycle, so
  // that each read and each write of the units is followed by a free cycle.
  assign paced = ilv_start ? ((ilv_mode == TF_ILV_QPP) && ilv_decoder && ilv_length[0]) :
      ilv_paced_q;
  assign pace_request = paced && !stall;
  assign ilv_stall_request = !net_room || qpp_wait || pace_request;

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
      .table_read_pair        (read_pair),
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
      read_capture  <= 1'b0;
      read_second   <= 1'b0;
    end else begin
      if (read_enable) begin
        read_valid_s1 <= read_valid;
        read_valid_s2 <= read_valid_s1;
      end
      read_capture <= read_advance && ilv_paced_q;
      read_second  <= read_advance && ilv_paced_q && read_pair_s1;
    end
  end

  always @(posedge clk) begin
    if (read_enable && read_valid) begin
      read_step_s1 <= read_step;
      read_pair_s1 <= read_pair;
    end
  end

  // addresses of steps t and t + 1, and their halves
  assign lane_address[0] = qpp_interleaved ? qpp_position[ADDR_WIDTH-1:0] : read_step_s1;
  assign lane_address[1] = qpp_interleaved ? qpp_position[POSITION_WIDTH+:ADDR_WIDTH] :
      read_step_s1 + STEP_ONE;
  assign lane_half = {lane_address[1][0], lane_address[0][0]};

  // Each half reads one address common to all banks. A paced pair reads
  // step t in its stage 1 cycle and step t + 1 in the stalled cycle after.
  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half_read
      wire first = (lane_half[0] == half);
      wire second = (lane_half[1] == half) && read_pair_s1 && !ilv_paced_q;

      assign half_read[half] = (read_advance && (first || second)) ||
          (read_second && (read_half_s2[1] == half));
      assign half_read_address[half] = read_second ? read_second_address :
          (first ? lane_address[0][ADDR_WIDTH-1:1] : lane_address[1][ADDR_WIDTH-1:1]);
    end
  endgenerate

  always @(posedge clk) begin
    if (read_advance) begin
      read_half_s2        <= lane_half;
      read_second_address <= lane_address[1][ADDR_WIDTH-1:1];
    end
  end

  genvar unit;
  genvar lane;
  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_unit
      localparam [BANK_WIDTH-1:0] UNIT_INDEX = unit;

      for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
        localparam integer INDEX = 2 * unit + lane;
        wire [    BANK_WIDTH-1:0] offset;
        wire [    BANK_WIDTH-1:0] qpp_unit_bank;
        wire [POSITION_WIDTH-1:0] natural_position;
        wire [POSITION_WIDTH-1:0] own_table_position;
        wire [    ADDR_WIDTH-1:0] qpp_address;
        reg  [    BANK_WIDTH-1:0] source;
        reg  [     TAG_WIDTH-1:0] tag;

        // the offset follows the parity of the lane's step
        assign offset = (read_step_s1[0] ^ (lane == 1)) ?
            qpp_offset_odd[unit*BANK_WIDTH+:BANK_WIDTH] :
            qpp_offset_even[unit*BANK_WIDTH+:BANK_WIDTH];
        assign qpp_address = qpp_position[lane*POSITION_WIDTH+:ADDR_WIDTH];
        assign qpp_unit_bank = qpp_position[lane*POSITION_WIDTH+ADDR_WIDTH+:BANK_WIDTH] + offset;
        assign natural_position = {UNIT_INDEX, lane_address[lane]};
        assign own_table_position = table_position[INDEX*POSITION_WIDTH+:POSITION_WIDTH];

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

        assign read_source[INDEX*BANK_WIDTH+:BANK_WIDTH]  = source;
        assign read_address[INDEX*ADDR_WIDTH+:ADDR_WIDTH] = lane_address[lane];

        always @(posedge clk) begin
          if (read_enable) begin
            read_source_s2[INDEX*BANK_WIDTH+:BANK_WIDTH] <= source;
            read_tag_s2[INDEX*TAG_WIDTH+:TAG_WIDTH] <= tag;
          end
        end

        // read stage 2, crossbar
        wire [BANK_WIDTH-1:0] source_s2 = read_source_s2[INDEX*BANK_WIDTH+:BANK_WIDTH];
        wire [WORD_WIDTH-1:0] word = lane_word[lane][source_s2*WORD_WIDTH+:WORD_WIDTH];

        always @(posedge clk) begin
          if (read_enable && read_valid_s2) begin
            read_la_q[INDEX*EXT_WIDTH+:EXT_WIDTH]  <= word[LLR_WIDTH+:EXT_WIDTH];
            read_ls_q[INDEX*LLR_WIDTH+:LLR_WIDTH]  <= word[LLR_WIDTH-1:0];
            read_tag_q[INDEX*TAG_WIDTH+:TAG_WIDTH] <= read_tag_s2[INDEX*TAG_WIDTH+:TAG_WIDTH];
          end
        end

        // writes
        wire [POSITION_WIDTH-1:0] write_target = write_tag[INDEX*TAG_WIDTH+:POSITION_WIDTH];
        wire [ADDR_WIDTH-1:0] write_address = write_target[ADDR_WIDTH-1:0];

        assign net_in_valid[INDEX] = write_valid[INDEX] && !stall;
        assign net_in_bank[INDEX*HALF_BANK_WIDTH+:HALF_BANK_WIDTH] = {
          write_target[POSITION_WIDTH-1:ADDR_WIDTH], write_address[0]
        };
        assign net_in_data[INDEX*ENTRY_WIDTH+:ENTRY_WIDTH] = {
          write_address[ADDR_WIDTH-1:1],
          write_extrinsic[INDEX*EXT_WIDTH+:EXT_WIDTH],
          write_ls[INDEX*LLR_WIDTH+:LLR_WIDTH],
          ilv_decoder_q,
          write_hard[INDEX],
          write_llr[INDEX*LLR_WIDTH+:LLR_WIDTH]
        };
      end

      // direct results, each lane to the half of its natural address

      // the natural bank is the unit's own
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TAG_WIDTH-1:0] natural_tag_0 = write_tag[(2*unit)*TAG_WIDTH+:TAG_WIDTH];
      wire [TAG_WIDTH-1:0] natural_tag_1 = write_tag[(2*unit+1)*TAG_WIDTH+:TAG_WIDTH];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ADDR_WIDTH-1:0] natural_address_0 = natural_tag_0[POSITION_WIDTH+:ADDR_WIDTH];
      wire [ADDR_WIDTH-1:0] natural_address_1 = natural_tag_1[POSITION_WIDTH+:ADDR_WIDTH];
      wire direct_write_0 = write_valid[2*unit] && !stall && !ilv_decoder_q;
      wire direct_write_1 = write_valid[2*unit+1] && !stall && !ilv_decoder_q;

      for (half = 0; half < 2; half = half + 1) begin : g_direct
        localparam integer RESULT = 2 * unit + half;
        wire from_first = (natural_address_0[0] == half);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            direct_valid[RESULT] <= 1'b0;
          end else begin
            direct_valid[RESULT] <= (direct_write_0 && from_first) ||
                (direct_write_1 && (natural_address_1[0] == half));
          end
        end

        always @(posedge clk) begin
          direct_address[RESULT*ADDR_WIDTH+:ADDR_WIDTH] <= from_first ? natural_address_0 :
              natural_address_1;
          direct_hard[RESULT] <= from_first ? write_hard[2*unit] : write_hard[2*unit+1];
          direct_llr[RESULT*LLR_WIDTH+:LLR_WIDTH] <= from_first ?
              write_llr[(2*unit)*LLR_WIDTH+:LLR_WIDTH] : write_llr[(2*unit+1)*LLR_WIDTH+:LLR_WIDTH];
        end
      end
    end
  endgenerate

  assign ilv_read_la  = read_la_q;
  assign ilv_read_ls  = read_ls_q;
  assign ilv_read_tag = read_tag_q;

  // extrinsic memory, two copies of every half-bank
  genvar bank;
  genvar copy;
  generate
    for (bank = 0; bank < UNITS; bank = bank + 1) begin : g_bank
      for (half = 0; half < 2; half = half + 1) begin : g_half
        localparam integer INDEX = 2 * bank + half;
        wire [     WORD_WIDTH-1:0] copy_read_data                                            [0:1];
        wire [    ENTRY_WIDTH-1:0] entry = net_out_data[INDEX*ENTRY_WIDTH+:ENTRY_WIDTH];
        wire [HALF_ADDR_WIDTH-1:0] entry_address = entry[ENTRY_WIDTH-1-:HALF_ADDR_WIDTH];
        wire [     WORD_WIDTH-1:0] entry_word = entry[LLR_WIDTH+2+:WORD_WIDTH];
        wire                       entry_result = net_out_valid[INDEX] && entry[LLR_WIDTH+1];
        localparam [0:0] HALF_BIT = half;

        for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
          localparam integer MEMORY = 2 * INDEX + copy;
          wire copy_read = half_read[half] && (ilv_read_copy_q == copy);
          wire copy_write = net_out_valid[INDEX] && (ilv_read_copy_q != copy);

          assign memory_enable[MEMORY] = copy_read || copy_write;
          assign memory_write[MEMORY] = copy_write;
          assign memory_address[MEMORY*HALF_ADDR_WIDTH+:HALF_ADDR_WIDTH] = copy_write ?
              entry_address : half_read_address[half];

          tf_ram_1rw #(
              .WIDTH     (WORD_WIDTH),
              .DEPTH     (HALF_DEPTH),
              .ADDR_WIDTH(HALF_ADDR_WIDTH)
          ) u_memory (
              .clk         (clk),
              .rst_n       (rst_n),
              .enable      (memory_enable[MEMORY]),
              .write_enable(memory_write[MEMORY]),
              .address     (memory_address[MEMORY*HALF_ADDR_WIDTH+:HALF_ADDR_WIDTH]),
              .write_data  (entry_word),
              .read_data   (copy_read_data[copy])
          );
        end

        assign half_read_data[INDEX*WORD_WIDTH+:WORD_WIDTH] = copy_read_data[ilv_read_copy_q];

        // results per half-bank
        assign ilv_result_valid[INDEX] = direct_valid[INDEX] || entry_result;
        assign ilv_result_address[INDEX*ADDR_WIDTH+:ADDR_WIDTH] = entry_result ?
            {entry_address, HALF_BIT} : direct_address[INDEX*ADDR_WIDTH+:ADDR_WIDTH];
        assign ilv_result_hard[INDEX] = entry_result ? entry[LLR_WIDTH] : direct_hard[INDEX];
        assign ilv_result_llr[INDEX*LLR_WIDTH+:LLR_WIDTH] = entry_result ? entry[LLR_WIDTH-1:0] :
            direct_llr[INDEX*LLR_WIDTH+:LLR_WIDTH];
      end

      // words of both lanes in this bank
      wire [WORD_WIDTH-1:0] even_word = half_read_data[(2*bank)*WORD_WIDTH+:WORD_WIDTH];
      wire [WORD_WIDTH-1:0] odd_word = half_read_data[(2*bank+1)*WORD_WIDTH+:WORD_WIDTH];

      // A paced pair takes step t from the word held in the stalled cycle,
      // because the second read may have replaced it in the same half.
      always @(posedge clk) begin
        if (read_capture) begin
          read_held_word[bank*WORD_WIDTH+:WORD_WIDTH] <= read_half_s2[0] ? odd_word : even_word;
        end
      end

      assign lane_word[0][bank*WORD_WIDTH+:WORD_WIDTH] = ilv_paced_q ?
          read_held_word[bank*WORD_WIDTH+:WORD_WIDTH] : (read_half_s2[0] ? odd_word : even_word);
      assign lane_word[1][bank*WORD_WIDTH+:WORD_WIDTH] = read_half_s2[1] ? odd_word : even_word;
    end
  endgenerate

  // write network
  tf_ilv_net #(
      .LANES     (LANES),
      .BANKS     (HALVES),
      .BANK_WIDTH(HALF_BANK_WIDTH),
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
