// Grants the shared demapper to the load path (requester 0) or the demap job
// unit (requester 1). A grant lasts until the requester's group with last is
// accepted, and a free demapper goes to the load path whenever it waits, so a
// load wins at every chunk boundary of a demap job. Output groups go back to
// the requester named by the owner bit that tf_dmp carries through.
module tf_dmp_arb (
    input clk,
    input rst_n,

    // load path input
    input          load_in_valid,
    output         load_in_ready,
    input  [255:0] load_in_symbols,
    input  [  2:0] load_in_count,
    input  [  2:0] load_in_modulation,
    input  [  1:0] load_in_correction,
    input          load_in_last,

    // load path output
    output         load_out_valid,
    input          load_out_ready,
    output [319:0] load_out_llr,
    output [  5:0] load_out_count,
    output         load_out_last,

    // demap job input
    input          job_in_valid,
    output         job_in_ready,
    input  [255:0] job_in_symbols,
    input  [  2:0] job_in_count,
    input  [  2:0] job_in_modulation,
    input  [  1:0] job_in_correction,
    input          job_in_last,

    // demap job output
    output         job_out_valid,
    input          job_out_ready,
    output [319:0] job_out_llr,
    output [  5:0] job_out_count,
    output         job_out_last,

    // tf_dmp
    output         dmp_in_valid,
    input          dmp_in_ready,
    output [255:0] dmp_in_symbols,
    output [  2:0] dmp_in_count,
    output [  2:0] dmp_in_modulation,
    output [  1:0] dmp_in_correction,
    output         dmp_in_owner,
    output         dmp_in_last,
    input          dmp_out_valid,
    output         dmp_out_ready,
    input  [319:0] dmp_out_llr,
    input  [  5:0] dmp_out_count,
    input          dmp_out_owner,
    input          dmp_out_last
);

  localparam OWNER_LOAD = 1'b0;
  localparam OWNER_JOB = 1'b1;

  // grant
  reg  arb_active;
  reg  arb_owner;
  wire arb_select = arb_active ? arb_owner : (load_in_valid ? OWNER_LOAD : OWNER_JOB);
  wire arb_take = dmp_in_valid && dmp_in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_active <= 1'b0;
      arb_owner  <= OWNER_LOAD;
    end else if (arb_take) begin
      arb_active <= !dmp_in_last;
      arb_owner  <= arb_select;
    end else if (dmp_in_valid) begin
      // A group offered to a stalled demapper keeps its requester, so the
      // input does not change under a valid that has not been taken.
      arb_active <= 1'b1;
      arb_owner  <= arb_select;
    end
  end

  // input side
  assign dmp_in_valid = (arb_select == OWNER_LOAD) ? load_in_valid : job_in_valid;
  assign dmp_in_symbols = (arb_select == OWNER_LOAD) ? load_in_symbols : job_in_symbols;
  assign dmp_in_count = (arb_select == OWNER_LOAD) ? load_in_count : job_in_count;
  assign dmp_in_modulation = (arb_select == OWNER_LOAD) ? load_in_modulation : job_in_modulation;
  assign dmp_in_correction = (arb_select == OWNER_LOAD) ? load_in_correction : job_in_correction;
  assign dmp_in_last = (arb_select == OWNER_LOAD) ? load_in_last : job_in_last;
  assign dmp_in_owner = arb_select;
  assign load_in_ready = dmp_in_ready && (arb_select == OWNER_LOAD);
  assign job_in_ready = dmp_in_ready && (arb_select == OWNER_JOB);

  // output side
  assign load_out_valid = dmp_out_valid && (dmp_out_owner == OWNER_LOAD);
  assign job_out_valid = dmp_out_valid && (dmp_out_owner == OWNER_JOB);
  assign dmp_out_ready = (dmp_out_owner == OWNER_LOAD) ? load_out_ready : job_out_ready;
  assign load_out_llr = dmp_out_llr;
  assign load_out_count = dmp_out_count;
  assign load_out_last = dmp_out_last;
  assign job_out_llr = dmp_out_llr;
  assign job_out_count = dmp_out_count;
  assign job_out_last = dmp_out_last;

endmodule
