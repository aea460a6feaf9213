// Decoder engine: two input slots, eight MAP units in lockstep, the
// interleaver (tf_ilv), the half-iteration control (tf_itc) and the result
// buffers. Jobs are decoded in dispatch order, one at a time, while the other
// slot loads, and a waiting job can be cancelled for a preemption until it
// starts or a table load is issued for it. Every other job ends once on the
// res port, and a result with data keeps its copy of the result buffers until
// tf_out releases it.
module tf_eng (
    input clk,
    input rst_n,

    // dispatch
    output [  1:0] eng_slot_busy,
    output [  1:0] eng_slot_started,
    output [  1:0] eng_table_known,
    output [  1:0] eng_table_ok,
    input          cancel_valid,
    input          cancel_slot,
    output         eng_cancel_ready,
    input          job_valid,
    output         job_ready,
    input          job_slot,
    input  [743:0] job_word,

    // load
    input          load_valid,
    output         load_ready,
    input          load_slot,
    input  [  2:0] load_bank,
    input  [  7:0] load_word,
    input  [191:0] load_data,
    input          load_tail_valid,
    input  [ 95:0] load_tail_data,
    input          load_end_valid,
    input          load_end_slot,
    input  [  3:0] load_end_status,

    // table client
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

    // table tag invalidation
    input        invalidate_valid,
    input [ 2:0] invalidate_queue,
    input [39:0] invalidate_address,
    input [13:0] invalidate_k,
    input        invalidate_all_of_queue,

    // results
    output         res_valid,
    input          res_ready,
    output [743:0] res_job,
    output [  3:0] res_status,
    output [  4:0] res_half_iterations,
    output [ 31:0] res_cycles,
    input  [  5:0] res_hard_addr,
    output [255:0] res_hard_data,
    input  [ 10:0] res_llr_addr,
    output [ 63:0] res_llr_data,
    input          res_release,

    input [7:0] qm_abort_mask
);

  `include "tf_defs.vh"

  localparam UNITS = TF_MAP_UNITS;
  localparam VW = TF_METRIC_VECTOR_WIDTH;
  localparam TAG = TF_MAP_TAG_WIDTH;

  // slot states
  localparam [1:0] SLOT_EMPTY = 2'd0;
  localparam [1:0] SLOT_WAIT = 2'd1;
  localparam [1:0] SLOT_RUN = 2'd2;
  localparam [1:0] SLOT_DONE = 2'd3;

  // table states of a slot
  localparam [2:0] TABLE_NONE = 3'd0;
  localparam [2:0] TABLE_NEED = 3'd1;
  localparam [2:0] TABLE_LOADING = 3'd2;
  localparam [2:0] TABLE_READY = 3'd3;
  localparam [2:0] TABLE_ERROR = 3'd4;

  // sequencer states seen here
  localparam [2:0] SEQ_IDLE = 3'd0;
  localparam [2:0] SEQ_RUN = 3'd5;

  localparam DESC0 = TF_JOB_DESC_LSB;
  localparam QUEUE_LSB = TF_JOB_HANDLE_LSB + TF_JOB_ENTRY_WIDTH;

  // Slots and their jobs

  reg  [                1:0] slot_state        [0:1];
  reg  [                2:0] slot_table        [0:1];
  reg  [                1:0] slot_table_set;
  reg  [                1:0] slot_loaded;
  reg  [                1:0] slot_free_pending;
  reg  [                1:0] slot_started;
  reg  [TF_STATUS_WIDTH-1:0] slot_load_status  [0:1];
  reg  [TF_STATUS_WIDTH-1:0] slot_table_status [0:1];
  reg  [              743:0] slot_job          [0:1];

  wire [                1:0] slot_abort;
  wire [                1:0] slot_table_mode;

  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot_fields
      assign slot_abort[slot] = qm_abort_mask[slot_job[slot][QUEUE_LSB+:TF_QUEUE_WIDTH]];
      assign slot_table_mode[slot] = slot_job[slot][DESC0+TF_D0_ILV_BIT];
      assign eng_slot_busy[slot] = (slot_state[slot] != SLOT_EMPTY);
      assign eng_table_known[slot] = (slot_table[slot] == TABLE_READY) ||
          (slot_table[slot] == TABLE_ERROR);
      assign eng_table_ok[slot] = (slot_table[slot] == TABLE_READY);
    end
  endgenerate

  // A slot is never read while it loads, so loads are always taken once the
  // reset is over. Dispatch waits for the same flag.
  reg load_ready_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_ready_r <= 1'b0;
    end else begin
      load_ready_r <= 1'b1;
    end
  end

  assign load_ready = load_ready_r;
  assign eng_slot_started = slot_started;
  assign job_ready = load_ready_r && (slot_state[job_slot] == SLOT_EMPTY);

  wire                          job_take = job_valid && job_ready;

  // Sequencer state and the settings of the running job

  wire    [                2:0] seq_state;
  wire                          seq_slot;
  wire                          eng_code;
  wire                          eng_mode;
  wire    [               13:0] eng_k;
  wire    [               10:0] eng_length;
  wire    [               13:0] eng_f1;
  wire    [               13:0] eng_f2;
  wire    [                1:0] eng_correction;
  wire    [                4:0] eng_scale;
  wire    [                4:0] eng_half_cap;
  wire    [                1:0] eng_et_mode;
  wire    [               23:0] eng_crc_poly;
  wire    [                4:0] eng_crc_length;
  wire    [               23:0] eng_crc_init;
  wire    [ TF_QUEUE_WIDTH-1:0] eng_queue;
  wire                          eng_table_set;
  wire                          eng_copy_base;
  reg                           eng_copy_next;
  wire    [             VW-1:0] eng_tail_beta_1;
  wire    [             VW-1:0] eng_tail_beta_2;
  wire                          eng_job_start;

  // result port
  reg                           res_valid_r;
  reg                           res_slot_r;
  reg     [TF_STATUS_WIDTH-1:0] res_status_r;
  reg     [                4:0] res_half_r;
  reg     [               31:0] res_cycles_r;
  reg                           res_data_r;
  reg                           eng_held;
  reg                           eng_hold_copy;

  wire                          eng_hold = eng_held || (res_valid_r && res_data_r);
  wire                          res_free = !res_valid_r && !eng_held;

  // tf_itc
  wire                          itc_half_start;
  wire    [                4:0] itc_half;
  wire    [                9:0] itc_crc_chunk;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [                4:0] itc_crc_half;  // only its parity picks the copy
  /* verilator lint_on UNUSEDSIGNAL */
  wire                          itc_end_valid;
  wire    [                1:0] itc_end_kind;
  wire    [                4:0] itc_end_half;
  wire                          itc_end_crc_fail;
  wire    [               31:0] itc_end_cycles;
  wire                          itc_idle;
  wire                          itc_end_ready = (seq_state == SEQ_RUN) && res_free;

  // Job ends before decoding: failed load, table error or abort. Any waiting
  // slot can end this way once nothing is in flight for it, and the running
  // job's end has priority on the result port.

  reg     [                1:0] early_ready;
  reg     [TF_STATUS_WIDTH-1:0] early_status                                       [0:1];
  integer                       early_index;

  always @(*) begin
    for (early_index = 0; early_index < 2; early_index = early_index + 1) begin
      early_ready[early_index] = (slot_state[early_index] == SLOT_WAIT) &&
          slot_loaded[early_index] && (slot_table[early_index] != TABLE_LOADING) &&
          (slot_abort[early_index] ||
           (slot_load_status[early_index] != TF_STATUS_OK) ||
           (slot_table[early_index] == TABLE_ERROR));
      if (slot_abort[early_index]) begin
        early_status[early_index] = TF_STATUS_ABORTED;
      end else if (slot_load_status[early_index] != TF_STATUS_OK) begin
        early_status[early_index] = slot_load_status[early_index];
      end else begin
        early_status[early_index] = slot_table_status[early_index];
      end
    end
  end

  wire itc_end_take = itc_end_valid && itc_end_ready;
  wire early_post = res_free && !itc_end_valid && (|early_ready);
  wire early_slot = early_ready[0] ? 1'b0 : 1'b1;

  // Preemption cancel

  // A waiting slot can be emptied until a table load is issued for it or its
  // end is decided by a failed load or an abort. The cancel wins over a table
  // issue and a start in the same cycle, because tf_sch has already taken the
  // job back by then.
  wire [1:0] slot_cancellable;
  wire [1:0] slot_cancel;

  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot_cancel
      assign slot_cancellable[slot] = (slot_state[slot] == SLOT_WAIT) &&
          (slot_table[slot] == TABLE_NONE || slot_table[slot] == TABLE_NEED) && !early_ready[slot];
      assign slot_cancel[slot] = cancel_valid && (cancel_slot == slot) && slot_cancellable[slot];
    end
  endgenerate

  assign eng_cancel_ready = slot_cancellable[cancel_slot];

  // a clean job of the sequencer's slot is ready to decode
  wire seq_ready = (seq_state == SEQ_IDLE) && itc_idle && (slot_state[seq_slot] == SLOT_WAIT) &&
      slot_loaded[seq_slot] && !early_ready[seq_slot] &&
      (slot_table[seq_slot] == TABLE_NONE || slot_table[seq_slot] == TABLE_READY) &&
      !(early_post && early_slot == seq_slot) && !slot_cancel[seq_slot];

  // table loads, one at a time, tf_ilv picks the set

  wire table_busy = (slot_table[0] == TABLE_LOADING) || (slot_table[1] == TABLE_LOADING);
  reg table_load_valid;
  reg table_load_slot;
  wire ilv_table_ready;
  wire ilv_table_error;
  reg [1:0] table_candidate;
  integer table_index;

  always @(*) begin
    for (table_index = 0; table_index < 2; table_index = table_index + 1) begin
      table_candidate[table_index] = (slot_state[table_index] == SLOT_WAIT) &&
          (slot_table[table_index] == TABLE_NEED) && !slot_abort[table_index] &&
          !slot_cancel[table_index] &&
          !(slot_loaded[table_index] && slot_load_status[table_index] != TF_STATUS_OK);
    end
  end

  // The older slot goes first when both wait for a table.
  wire table_pick = table_candidate[seq_slot] ? seq_slot : ~seq_slot;
  wire table_issue = !table_busy && !table_load_valid && (|table_candidate);
  wire [3:0] ilv_table_status;
  wire ilv_table_load_set;
  reg [1:0] table_held;
  integer held_index;

  // sets that the loader must not overwrite
  always @(*) begin
    table_held = 2'b00;
    if (seq_state != SEQ_IDLE && eng_mode == TF_ILV_TABLE) begin
      table_held[eng_table_set] = 1'b1;
    end
    for (held_index = 0; held_index < 2; held_index = held_index + 1) begin
      if (slot_table[held_index] == TABLE_READY && slot_state[held_index] != SLOT_EMPTY) begin
        table_held[slot_table_set[held_index]] = 1'b1;
      end
    end
  end

  // Slot bookkeeping

  integer slot_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot_index = 0; slot_index < 2; slot_index = slot_index + 1) begin
        slot_state[slot_index] <= SLOT_EMPTY;
        slot_table[slot_index] <= TABLE_NONE;
        slot_load_status[slot_index] <= TF_STATUS_OK;
      end
      slot_table_set <= 2'b00;
      slot_loaded <= 2'b00;
      slot_free_pending <= 2'b00;
      slot_started <= 2'b00;
      table_load_valid <= 1'b0;
      table_load_slot <= 1'b0;
      slot_table_status[0] <= TF_STATUS_OK;
      slot_table_status[1] <= TF_STATUS_OK;
    end else begin
      table_load_valid <= 1'b0;

      // dispatch
      if (job_take) begin
        slot_state[job_slot] <= SLOT_WAIT;
        slot_loaded[job_slot] <= 1'b0;
        slot_free_pending[job_slot] <= 1'b0;
        slot_started[job_slot] <= 1'b0;
        slot_load_status[job_slot] <= TF_STATUS_OK;
        slot_table[job_slot] <= job_word[DESC0+TF_D0_ILV_BIT] ? TABLE_NEED : TABLE_NONE;
      end

      // A late load end of a cancelled job finds its slot empty and is dropped.
      if (load_end_valid && slot_state[load_end_slot] != SLOT_EMPTY) begin
        slot_loaded[load_end_slot] <= 1'b1;
        slot_load_status[load_end_slot] <= load_end_status;
      end

      // table load
      if (table_issue) begin
        table_load_valid <= 1'b1;
        table_load_slot <= table_pick;
        slot_table[table_pick] <= TABLE_LOADING;
      end else if (slot_table[table_load_slot] == TABLE_LOADING && ilv_table_ready) begin
        slot_table[table_load_slot] <= ilv_table_error ? TABLE_ERROR : TABLE_READY;
        slot_table_status[table_load_slot] <= ilv_table_status;
        slot_table_set[table_load_slot] <= ilv_table_load_set;
      end

      // cancel
      for (slot_index = 0; slot_index < 2; slot_index = slot_index + 1) begin
        if (slot_cancel[slot_index]) begin
          slot_state[slot_index]  <= SLOT_EMPTY;
          slot_loaded[slot_index] <= 1'b0;
          slot_table[slot_index]  <= TABLE_NONE;
        end
      end

      // start, end and release
      // Started is raised when the sequencer takes the job, a few cycles
      // before half-iteration 1, so a preemption can never meet the tails.
      if (seq_ready) begin
        slot_state[seq_slot]   <= SLOT_RUN;
        slot_started[seq_slot] <= 1'b1;
      end
      if (itc_end_take) begin
        slot_state[seq_slot] <= SLOT_DONE;
      end
      if (early_post) begin
        slot_state[early_slot] <= SLOT_DONE;
      end
      if (res_valid_r && res_ready && !res_data_r) begin
        slot_free_pending[res_slot_r] <= 1'b1;
      end
      if (eng_held && res_release) begin
        slot_free_pending[res_slot_r] <= 1'b1;
      end
      for (slot_index = 0; slot_index < 2; slot_index = slot_index + 1) begin
        if (slot_free_pending[slot_index] && slot_state[slot_index] == SLOT_DONE &&
            !(seq_state != SEQ_IDLE && seq_slot == slot_index[0])) begin
          slot_state[slot_index] <= SLOT_EMPTY;
          slot_free_pending[slot_index] <= 1'b0;
          slot_started[slot_index] <= 1'b0;
          slot_table[slot_index] <= TABLE_NONE;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (job_take) begin
      slot_job[job_slot] <= job_word;
    end
  end

  // Sequencer

  wire [95:0] slot_tail_0;
  wire [95:0] slot_tail_1;
  wire [ 1:0] slot_wait;
  wire [ 1:0] slot_run;
  wire [ 1:0] slot_done;

  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot_states
      assign slot_wait[slot] = (slot_state[slot] == SLOT_WAIT);
      assign slot_run[slot]  = (slot_state[slot] == SLOT_RUN);
      assign slot_done[slot] = (slot_state[slot] == SLOT_DONE);
    end
  endgenerate

  tf_eng_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_ready      (seq_ready),
      .slot_wait      (slot_wait),
      .slot_run       (slot_run),
      .slot_done      (slot_done),
      .slot_table_mode(slot_table_mode),
      .slot_table_set (slot_table_set),
      .seq_job        (slot_job[seq_slot]),
      .slot_tail_0    (slot_tail_0),
      .slot_tail_1    (slot_tail_1),
      .eng_copy_next  (eng_copy_next),
      .itc_idle       (itc_idle),
      .seq_state      (seq_state),
      .seq_slot       (seq_slot),
      .eng_code       (eng_code),
      .eng_mode       (eng_mode),
      .eng_k          (eng_k),
      .eng_length     (eng_length),
      .eng_f1         (eng_f1),
      .eng_f2         (eng_f2),
      .eng_correction (eng_correction),
      .eng_scale      (eng_scale),
      .eng_half_cap   (eng_half_cap),
      .eng_et_mode    (eng_et_mode),
      .eng_crc_poly   (eng_crc_poly),
      .eng_crc_length (eng_crc_length),
      .eng_crc_init   (eng_crc_init),
      .eng_queue      (eng_queue),
      .eng_table_set  (eng_table_set),
      .eng_copy_base  (eng_copy_base),
      .eng_tail_beta_1(eng_tail_beta_1),
      .eng_tail_beta_2(eng_tail_beta_2),
      .eng_job_start  (eng_job_start)
  );

  // Result port

  wire end_data = itc_end_take && (itc_end_kind == 2'd0);
  wire end_copy = eng_copy_base ^ ~itc_end_half[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_r <= 1'b0;
      res_slot_r <= 1'b0;
      res_status_r <= TF_STATUS_OK;
      res_half_r <= 5'd0;
      res_cycles_r <= 32'd0;
      res_data_r <= 1'b0;
      eng_held <= 1'b0;
      eng_hold_copy <= 1'b0;
      eng_copy_next <= 1'b0;
    end else begin
      if (res_valid_r && res_ready) begin
        res_valid_r <= 1'b0;
        eng_held <= res_data_r;
      end
      if (eng_held && res_release) begin
        eng_held <= 1'b0;
      end

      if (itc_end_take) begin
        res_valid_r  <= 1'b1;
        res_slot_r   <= seq_slot;
        res_half_r   <= itc_end_half;
        res_cycles_r <= itc_end_cycles;
        res_data_r   <= end_data;
        case (itc_end_kind)
          2'd0: res_status_r <= itc_end_crc_fail ? TF_STATUS_CRC_FAIL : TF_STATUS_OK;
          2'd1: res_status_r <= TF_STATUS_TABLE;
          default: res_status_r <= TF_STATUS_ABORTED;
        endcase
        if (end_data) begin
          eng_hold_copy <= end_copy;
          eng_copy_next <= ~end_copy;
        end
      end else if (early_post) begin
        res_valid_r  <= 1'b1;
        res_slot_r   <= early_slot;
        res_half_r   <= 5'd0;
        res_cycles_r <= 32'd0;
        res_data_r   <= 1'b0;
        res_status_r <= early_status[early_slot];
      end
    end
  end

  assign res_valid = res_valid_r;
  assign res_job = slot_job[res_slot_r];
  assign res_status = res_status_r;
  assign res_half_iterations = res_half_r;
  assign res_cycles = res_cycles_r;

  // MAP units, common request and stall

  wire                 stall;
  wire                 ilv_stall_request;

  // Units 1 to 7 repeat unit 0's request, done and busy in lockstep (the
  // bound checker compares them), and the chain ends are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    UNITS-1:0] map_read_valid;
  wire [    UNITS-1:0] map_read_segment;
  wire [ UNITS*11-1:0] map_read_step;
  wire [    UNITS-1:0] map_out_valid;
  wire [UNITS*TAG-1:0] map_out_tag;
  wire [  UNITS*9-1:0] map_out_extrinsic;
  wire [  UNITS*8-1:0] map_out_ls;
  wire [  UNITS*8-1:0] map_out_llr;
  wire [    UNITS-1:0] map_out_hard;
  wire [    UNITS-1:0] map_done;
  wire [    UNITS-1:0] map_busy;
  wire [ UNITS*VW-1:0] map_alpha_out;
  wire [ UNITS*VW-1:0] map_beta_out;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ UNITS*VW-1:0] map_alpha_in;
  wire [ UNITS*VW-1:0] map_beta_in;

  reg  [  UNITS*8-1:0] eng_read_ls_s4;
  reg  [  UNITS*9-1:0] eng_read_la_s4;
  reg  [  UNITS*8-1:0] eng_read_lp_s4;
  reg  [UNITS*TAG-1:0] eng_read_tag_s4;

  wire                 half_decoder = ~itc_half[0];
  wire                 half_first_pass = (itc_half <= 5'd2);
  wire                 half_first = (itc_half == 5'd1);
  wire                 read_valid = map_read_valid[0];
  wire                 read_segment = map_read_segment[0];
  wire [         10:0] read_step = map_read_step[10:0];

  // The stall is registered because it gates every flop of the eight units.
  // tf_ilv keeps room in its FIFOs for the extra cycle of writes.
  reg                  eng_stall;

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
          .map_read_segment (map_read_segment[unit]),
          .map_read_step    (map_read_step[11*unit+:11]),
          .map_read_ls      (eng_read_ls_s4[8*unit+:8]),
          .map_read_la      (eng_read_la_s4[9*unit+:9]),
          .map_read_lp      (eng_read_lp_s4[8*unit+:8]),
          .map_read_tag     (eng_read_tag_s4[TAG*unit+:TAG]),
          .map_out_valid    (map_out_valid[unit]),
          .map_out_tag      (map_out_tag[TAG*unit+:TAG]),
          .map_out_extrinsic(map_out_extrinsic[9*unit+:9]),
          .map_out_ls       (map_out_ls[8*unit+:8]),
          .map_out_llr      (map_out_llr[8*unit+:8]),
          .map_out_hard     (map_out_hard[unit]),
          .map_done         (map_done[unit]),
          .map_busy         (map_busy[unit])
      );
    end
  endgenerate

  // Read path: slot words, then tf_ilv's data joined with Lp in the last stage

  wire [  UNITS*8-1:0] slot_ls_s2;
  wire [  UNITS*8-1:0] slot_lp_s2;
  reg  [  UNITS*8-1:0] slot_ls_s3;
  reg  [  UNITS*8-1:0] slot_lp_s3;
  wire [  UNITS*9-1:0] ilv_read_la;
  wire [  UNITS*8-1:0] ilv_read_ls;
  wire [UNITS*TAG-1:0] ilv_read_tag;

  // Words still in flight to a cancelled slot are taken and dropped.
  tf_eng_slots u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .load_valid     (load_valid && eng_slot_busy[load_slot]),
      .load_slot      (load_slot),
      .load_bank      (load_bank),
      .load_word      (load_word),
      .load_data      (load_data),
      .load_tail_valid(load_tail_valid && eng_slot_busy[load_slot]),
      .load_tail_data (load_tail_data),
      .slot_tail_0    (slot_tail_0),
      .slot_tail_1    (slot_tail_1),
      .stall          (stall),
      .read_slot      (seq_slot),
      .read_decoder   (half_decoder),
      .read_restart   (itc_half_start),
      .read_valid     (read_valid),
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
      eng_read_la_s4 <= half_first ? {(UNITS * 9) {1'b0}} : ilv_read_la;
    end
  end

  // Interleaver, write network and result buffers

  wire [   UNITS-1:0] ilv_result_valid;
  wire [UNITS*11-1:0] ilv_result_address;
  wire [   UNITS-1:0] ilv_result_hard;
  wire [ UNITS*8-1:0] ilv_result_llr;
  wire                ilv_idle;
  wire                ilv_perm_error;
  wire                result_idle;
  wire                result_changed;
  wire [        15:0] crc_data;
  wire                itc_crc_read;

  tf_ilv u_ilv (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .stall                  (stall),
      .ilv_start              (itc_half_start),
      .ilv_decoder            (half_decoder),
      .ilv_mode               (eng_mode),
      .ilv_length             (eng_length),
      .ilv_k                  (eng_k),
      .ilv_f1                 (eng_f1),
      .ilv_f2                 (eng_f2),
      .ilv_table_set          (eng_table_set),
      .ilv_read_copy          (itc_half[0]),
      .ilv_check              ((itc_half == 5'd2) && (eng_mode == TF_ILV_QPP)),
      .read_valid             (read_valid && !stall),
      .read_segment           (read_segment),
      .read_step              (read_step),
      .ilv_read_la            (ilv_read_la),
      .ilv_read_ls            (ilv_read_ls),
      .ilv_read_tag           (ilv_read_tag),
      .write_valid            (map_out_valid & {UNITS{!stall}}),
      .write_tag              (map_out_tag),
      .write_extrinsic        (map_out_extrinsic),
      .write_ls               (map_out_ls),
      .write_hard             (map_out_hard),
      .write_llr              (map_out_llr),
      .ilv_stall_request      (ilv_stall_request),
      .ilv_result_valid       (ilv_result_valid),
      .ilv_result_address     (ilv_result_address),
      .ilv_result_hard        (ilv_result_hard),
      .ilv_result_llr         (ilv_result_llr),
      .ilv_idle               (ilv_idle),
      .ilv_perm_error         (ilv_perm_error),
      .table_load_valid       (table_load_valid),
      .table_load_job         (slot_job[table_load_slot]),
      .table_load_held        (table_held),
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
      .qm_abort_mask          (qm_abort_mask)
  );

  tf_eng_result u_result (
      .clk              (clk),
      .rst_n            (rst_n),
      .result_copy      (eng_copy_base ^ ~itc_half[0]),
      .result_clear     (itc_half_start),
      .result_length    (eng_length),
      .result_valid     (ilv_result_valid),
      .result_address   (ilv_result_address),
      .result_hard      (ilv_result_hard),
      .result_llr       (ilv_result_llr),
      .result_idle      (result_idle),
      .result_changed   (result_changed),
      .crc_read         (itc_crc_read),
      .crc_copy         (eng_copy_base ^ ~itc_crc_half[0]),
      .crc_chunk        (itc_crc_chunk),
      .crc_data         (crc_data),
      .read_copy        (eng_hold_copy),
      .read_enable      (eng_hold),
      .read_hard_address(res_hard_addr),
      .read_hard_data   (res_hard_data),
      .read_llr_address (res_llr_addr),
      .read_llr_data    (res_llr_data)
  );

  // Half-iteration control

  tf_itc u_itc (
      .clk             (clk),
      .rst_n           (rst_n),
      .itc_job_start   (eng_job_start),
      .job_half_cap    (eng_half_cap),
      .job_et_mode     (eng_et_mode),
      .job_check       (eng_mode == TF_ILV_QPP),
      .job_k           (eng_k),
      .job_crc_poly    (eng_crc_poly),
      .job_crc_length  (eng_crc_length),
      .job_crc_init    (eng_crc_init),
      .job_abort       (qm_abort_mask[eng_queue]),
      .half_hold       (eng_hold && (eng_hold_copy == (eng_copy_base ^ ~itc_half[0]))),
      .stall           (stall),
      .itc_half_start  (itc_half_start),
      .itc_half        (itc_half),
      .map_done        (map_done[0]),
      .ilv_idle        (ilv_idle),
      .result_idle     (result_idle),
      .ilv_perm_error  (ilv_perm_error),
      .result_changed  (result_changed),
      .itc_crc_read    (itc_crc_read),
      .itc_crc_chunk   (itc_crc_chunk),
      .itc_crc_half    (itc_crc_half),
      .crc_data        (crc_data),
      .itc_end_valid   (itc_end_valid),
      .itc_end_ready   (itc_end_ready),
      .itc_end_kind    (itc_end_kind),
      .itc_end_half    (itc_end_half),
      .itc_end_crc_fail(itc_end_crc_fail),
      .itc_end_cycles  (itc_end_cycles),
      .itc_idle        (itc_idle)
  );

endmodule
