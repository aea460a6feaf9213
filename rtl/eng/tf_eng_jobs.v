// Job bookkeeping of the engine. Each of the two slots follows its job from
// dispatch to release, through its table load, a preemption cancel or an end
// before decoding. Jobs start in dispatch order, and a result with data holds
// its copy of the result buffers until tf_out releases it.
module tf_eng_jobs (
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
    output           load_ready,
    input            load_end_valid,
    input            load_end_slot,
    input      [3:0] load_end_status,
    output reg [1:0] slot_loaded,

    // sequencer
    input      [  2:0] seq_state,
    input              seq_slot,
    input              eng_mode,
    input              eng_table_set,
    input              eng_copy_base,
    output             seq_ready,
    output     [  1:0] slot_wait,
    output     [  1:0] slot_run,
    output     [  1:0] slot_done,
    output     [  1:0] slot_table_mode,
    output reg [  1:0] slot_table_set,
    output     [743:0] seq_job,
    output reg         eng_copy_next,

    // table loads
    output reg         table_load_valid,
    output reg         table_load_slot,
    output     [743:0] table_load_job,
    output reg [  1:0] table_held,
    input              ilv_table_ready,
    input              ilv_table_error,
    input      [  3:0] ilv_table_status,
    input              ilv_table_load_set,

    // job end from tf_itc
    input         itc_idle,
    input         itc_end_valid,
    output        itc_end_ready,
    input  [ 1:0] itc_end_kind,
    input  [ 4:0] itc_end_half,
    input         itc_end_crc_fail,
    input  [31:0] itc_end_cycles,

    // results
    output             res_valid,
    input              res_ready,
    output             res_slot,
    output     [743:0] res_job,
    output     [  3:0] res_status,
    output     [  4:0] res_half_iterations,
    output     [ 31:0] res_cycles,
    input              res_release,
    output reg         eng_held,
    output             eng_hold,
    output reg         eng_hold_copy,

    input [7:0] qm_abort_mask
);

  `include "tf_defs.vh"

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
  reg  [                1:0] slot_free_pending;
  reg  [                1:0] slot_started;
  reg  [TF_STATUS_WIDTH-1:0] slot_load_status  [0:1];
  reg  [TF_STATUS_WIDTH-1:0] slot_table_status [0:1];
  reg  [              743:0] slot_job          [0:1];

  wire [                1:0] slot_abort;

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

  wire                       job_take = job_valid && job_ready;

  // result port
  reg                        res_valid_r;
  reg                        res_slot_r;
  reg  [TF_STATUS_WIDTH-1:0] res_status_r;
  reg  [                4:0] res_half_r;
  reg  [               31:0] res_cycles_r;
  reg                        res_data_r;

  wire                       res_free = !res_valid_r && !eng_held;

  assign eng_hold = eng_held || (res_valid_r && res_data_r);
  assign itc_end_ready = (seq_state == SEQ_RUN) && res_free;

  // Ends before decoding, after a failed load, a table error or an abort. Any
  // waiting slot can end this way once nothing is in flight for it, and the
  // end of the running job has priority on the result port.
  reg     [                1:0] early_ready;
  reg     [TF_STATUS_WIDTH-1:0] early_status[0:1];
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

  // job ready for the sequencer
  assign seq_ready = (seq_state == SEQ_IDLE) && itc_idle && (slot_state[seq_slot] == SLOT_WAIT) &&
      slot_loaded[seq_slot] && !early_ready[seq_slot] &&
      (slot_table[seq_slot] == TABLE_NONE || slot_table[seq_slot] == TABLE_READY) &&
      !(early_post && early_slot == seq_slot) && !slot_cancel[seq_slot];

  // table loads

  wire table_busy = (slot_table[0] == TABLE_LOADING) || (slot_table[1] == TABLE_LOADING);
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

  // older slot first when both wait
  wire table_pick = table_candidate[seq_slot] ? seq_slot : ~seq_slot;
  wire table_issue = !table_busy && !table_load_valid && (|table_candidate);
  integer held_index;

  // sets in use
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

      // drop a late load end of a cancelled job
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
      // We raise started when the sequencer takes the job, a few cycles
      // before half-iteration 1, so a preemption never meets the tail steps.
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

  // slot states for the sequencer

  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot_states
      assign slot_wait[slot] = (slot_state[slot] == SLOT_WAIT);
      assign slot_run[slot]  = (slot_state[slot] == SLOT_RUN);
      assign slot_done[slot] = (slot_state[slot] == SLOT_DONE);
    end
  endgenerate

  assign seq_job = slot_job[seq_slot];
  assign table_load_job = slot_job[table_load_slot];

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
  assign res_slot = res_slot_r;

endmodule
