// Decoder engine with two input slots, eight MAP units in lockstep, the
// interleaver and the result buffers. Jobs are decoded one at a time in
// dispatch order while the other slot loads. A waiting job can be cancelled
// for a preemption until it starts or its table load is issued, and every
// other job ends once on the res port. A result with data keeps its copy of
// the result buffers until tf_out releases it.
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
    input  [  7:0] res_hard_addr,
    output [ 63:0] res_hard_data,
    input  [  9:0] res_llr_addr,
    output [127:0] res_llr_data,
    input          res_release,
    output         res_release_wait,

    input [7:0] qm_abort_mask
);

  `include "tf_defs.vh"

  localparam UNITS = TF_MAP_UNITS;
  localparam VW = TF_METRIC_VECTOR_WIDTH;
  localparam TAG = TF_MAP_TAG_WIDTH;
  localparam LANES = 2;
  localparam LANE_COUNT = LANES * UNITS;

  // Jobs, table loads, results

  // Read only by the bound checker, which also compares the requests, done
  // and busy of the eight units.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [               1:0] slot_loaded;
  wire                      table_load_slot;
  wire                      res_slot;
  wire                      eng_held;
  wire [         UNITS-1:0] map_read_valid;
  wire [         UNITS-1:0] map_read_pair;
  wire [         UNITS-1:0] map_read_segment;
  wire [      UNITS*11-1:0] map_read_step;
  wire [         UNITS-1:0] map_done;
  wire [         UNITS-1:0] map_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                      seq_ready;
  wire [               1:0] slot_wait;
  wire [               1:0] slot_run;
  wire [               1:0] slot_done;
  wire [               1:0] slot_table_mode;
  wire [               1:0] slot_table_set;
  wire [             743:0] seq_job;
  wire                      eng_copy_next;
  wire                      table_load_valid;
  wire [             743:0] table_load_job;
  wire [               1:0] table_held;
  wire                      ilv_table_ready;
  wire                      ilv_table_error;
  wire [               3:0] ilv_table_status;
  wire                      ilv_table_load_set;
  wire                      eng_hold;
  wire                      eng_hold_copy;

  // sequencer
  wire [               2:0] seq_state;
  wire                      seq_slot;
  wire                      eng_code;
  wire                      eng_mode;
  wire [              13:0] eng_k;
  wire [              10:0] eng_length;
  wire [              13:0] eng_f1;
  wire [              13:0] eng_f2;
  wire [               1:0] eng_correction;
  wire [               4:0] eng_scale;
  wire [               4:0] eng_half_cap;
  wire [               1:0] eng_et_mode;
  wire [              23:0] eng_crc_poly;
  wire [               4:0] eng_crc_length;
  wire [              23:0] eng_crc_init;
  wire [TF_QUEUE_WIDTH-1:0] eng_queue;
  wire                      eng_table_set;
  wire                      eng_copy_base;
  wire [            VW-1:0] eng_tail_beta_1;
  wire [            VW-1:0] eng_tail_beta_2;
  wire                      eng_job_start;
  wire [              95:0] slot_tail_0;
  wire [              95:0] slot_tail_1;

  // tf_itc
  wire                      itc_half_start;
  wire [               4:0] itc_half;
  wire [               9:0] itc_crc_chunk;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [               4:0] itc_crc_half;  // only its parity picks the copy
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      itc_end_valid;
  wire                      itc_end_ready;
  wire [               1:0] itc_end_kind;
  wire [               4:0] itc_end_half;
  wire                      itc_end_crc_fail;
  wire [              31:0] itc_end_cycles;
  wire                      itc_idle;

  tf_eng_jobs u_jobs (
      .clk                (clk),
      .rst_n              (rst_n),
      .eng_slot_busy      (eng_slot_busy),
      .eng_slot_started   (eng_slot_started),
      .eng_table_known    (eng_table_known),
      .eng_table_ok       (eng_table_ok),
      .cancel_valid       (cancel_valid),
      .cancel_slot        (cancel_slot),
      .eng_cancel_ready   (eng_cancel_ready),
      .job_valid          (job_valid),
      .job_ready          (job_ready),
      .job_slot           (job_slot),
      .job_word           (job_word),
      .load_ready         (load_ready),
      .load_end_valid     (load_end_valid),
      .load_end_slot      (load_end_slot),
      .load_end_status    (load_end_status),
      .slot_loaded        (slot_loaded),
      .seq_state          (seq_state),
      .seq_slot           (seq_slot),
      .eng_mode           (eng_mode),
      .eng_table_set      (eng_table_set),
      .eng_copy_base      (eng_copy_base),
      .seq_ready          (seq_ready),
      .slot_wait          (slot_wait),
      .slot_run           (slot_run),
      .slot_done          (slot_done),
      .slot_table_mode    (slot_table_mode),
      .slot_table_set     (slot_table_set),
      .seq_job            (seq_job),
      .eng_copy_next      (eng_copy_next),
      .table_load_valid   (table_load_valid),
      .table_load_slot    (table_load_slot),
      .table_load_job     (table_load_job),
      .table_held         (table_held),
      .ilv_table_ready    (ilv_table_ready),
      .ilv_table_error    (ilv_table_error),
      .ilv_table_status   (ilv_table_status),
      .ilv_table_load_set (ilv_table_load_set),
      .itc_idle           (itc_idle),
      .itc_end_valid      (itc_end_valid),
      .itc_end_ready      (itc_end_ready),
      .itc_end_kind       (itc_end_kind),
      .itc_end_half       (itc_end_half),
      .itc_end_crc_fail   (itc_end_crc_fail),
      .itc_end_cycles     (itc_end_cycles),
      .res_valid          (res_valid),
      .res_ready          (res_ready),
      .res_slot           (res_slot),
      .res_job            (res_job),
      .res_status         (res_status),
      .res_half_iterations(res_half_iterations),
      .res_cycles         (res_cycles),
      .res_release        (res_release),
      .eng_held           (eng_held),
      .eng_hold           (eng_hold),
      .eng_hold_copy      (eng_hold_copy),
      .qm_abort_mask      (qm_abort_mask)
  );

  // Sequencer

  tf_eng_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_ready      (seq_ready),
      .slot_wait      (slot_wait),
      .slot_run       (slot_run),
      .slot_done      (slot_done),
      .slot_table_mode(slot_table_mode),
      .slot_table_set (slot_table_set),
      .seq_job        (seq_job),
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

  // MAP units and read path

  wire                      stall;
  wire                      ilv_stall_request;
  wire                      read_valid;
  wire                      read_segment;
  wire [              10:0] read_step;
  wire [  LANE_COUNT*9-1:0] ilv_read_la;
  wire [  LANE_COUNT*8-1:0] ilv_read_ls;
  wire [LANE_COUNT*TAG-1:0] ilv_read_tag;
  wire [    LANE_COUNT-1:0] map_out_valid;
  wire                      read_pair;
  wire [LANE_COUNT*TAG-1:0] map_out_tag;
  wire [  LANE_COUNT*9-1:0] map_out_extrinsic;
  wire [  LANE_COUNT*8-1:0] map_out_ls;
  wire [  LANE_COUNT*8-1:0] map_out_llr;
  wire [    LANE_COUNT-1:0] map_out_hard;
  wire                      half_decoder = ~itc_half[0];

  // words in flight to a cancelled slot are dropped
  tf_eng_array u_array (
      .clk              (clk),
      .rst_n            (rst_n),
      .itc_half_start   (itc_half_start),
      .itc_half         (itc_half),
      .seq_slot         (seq_slot),
      .eng_code         (eng_code),
      .eng_correction   (eng_correction),
      .eng_scale        (eng_scale),
      .eng_length       (eng_length),
      .eng_tail_beta_1  (eng_tail_beta_1),
      .eng_tail_beta_2  (eng_tail_beta_2),
      .load_valid       (load_valid && eng_slot_busy[load_slot]),
      .load_slot        (load_slot),
      .load_bank        (load_bank),
      .load_word        (load_word),
      .load_data        (load_data),
      .load_tail_valid  (load_tail_valid && eng_slot_busy[load_slot]),
      .load_tail_data   (load_tail_data),
      .slot_tail_0      (slot_tail_0),
      .slot_tail_1      (slot_tail_1),
      .ilv_stall_request(ilv_stall_request),
      .stall            (stall),
      .map_read_valid   (map_read_valid),
      .map_read_pair    (map_read_pair),
      .map_read_segment (map_read_segment),
      .map_read_step    (map_read_step),
      .read_valid       (read_valid),
      .read_pair        (read_pair),
      .read_segment     (read_segment),
      .read_step        (read_step),
      .ilv_read_la      (ilv_read_la),
      .ilv_read_ls      (ilv_read_ls),
      .ilv_read_tag     (ilv_read_tag),
      .map_out_valid    (map_out_valid),
      .map_out_tag      (map_out_tag),
      .map_out_extrinsic(map_out_extrinsic),
      .map_out_ls       (map_out_ls),
      .map_out_llr      (map_out_llr),
      .map_out_hard     (map_out_hard),
      .map_done         (map_done),
      .map_busy         (map_busy)
  );

  // Interleaver and result buffers

  wire [   LANE_COUNT-1:0] ilv_result_valid;
  wire [LANE_COUNT*11-1:0] ilv_result_address;
  wire [   LANE_COUNT-1:0] ilv_result_hard;
  wire [ LANE_COUNT*8-1:0] ilv_result_llr;
  wire                     ilv_idle;
  wire                     ilv_perm_known;
  wire                     ilv_perm_error;
  wire                     result_idle;
  wire                     result_changed;
  wire [             15:0] crc_data;
  wire                     itc_crc_read;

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
      .ilv_check              (eng_mode == TF_ILV_QPP),
      .read_valid             (read_valid && !stall),
      .read_pair              (read_pair),
      .read_segment           (read_segment),
      .read_step              (read_step),
      .ilv_read_la            (ilv_read_la),
      .ilv_read_ls            (ilv_read_ls),
      .ilv_read_tag           (ilv_read_tag),
      .write_valid            (map_out_valid & {LANE_COUNT{!stall}}),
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
      .ilv_perm_known         (ilv_perm_known),
      .ilv_perm_error         (ilv_perm_error),
      .table_load_valid       (table_load_valid),
      .table_load_job         (table_load_job),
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
      .ilv_perm_known  (ilv_perm_known),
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
      .itc_idle        (itc_idle),
      .itc_release_wait(res_release_wait)
  );

endmodule
