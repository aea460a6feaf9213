// Handshakes, carried fields and LLR accuracy of tf_dmp, bound into every instance
module tf_dmp_chk (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [255:0] in_symbols,
    input logic [2:0] in_count,
    input logic [2:0] in_modulation,
    input logic [1:0] in_correction,
    input logic in_owner,
    input logic in_last,
    input logic out_valid,
    input logic out_ready,
    input logic [319:0] out_llr,
    input logic [5:0] out_count,
    input logic out_owner,
    input logic out_last
);

  typedef struct packed {
    logic [255:0] symbols;
    logic [2:0] count;
    logic [2:0] modulation;
    logic [1:0] correction;
    logic owner;
    logic last;
  } group_t;

  // Groups accepted and not yet returned, oldest first
  group_t pending[$];

  // Largest error of one max* against the Jacobian logarithm, per mode
  function automatic real maxstar_error(logic [1:0] correction);
    case (correction)
      2'd0: return 0.694;
      2'd1: return 0.299;
      default: return 0.108;
    endcase
  endfunction

  function automatic real log_add(real a, real b);
    real larger = (a > b) ? a : b;
    real smaller = (a > b) ? b : a;
    return larger + $ln(1.0 + $exp(smaller - larger));
  endfunction

  // Natural-log LLR of label bit label_bit, in LLR units
  function automatic real exact_llr(int sample, int scale, int bits, int label_bit);
    real r = real'(sample) / 256.0;
    real s = real'(scale) / 256.0;
    real side[2];
    bit seen[2];
    seen[0] = 1'b0;
    seen[1] = 1'b0;
    side[0] = 0.0;
    side[1] = 0.0;
    for (int j = 0; j < (1 << bits); j++) begin
      int  level = 2 * j - ((1 << bits) - 1);
      int  gray = j ^ (j >> 1);
      int  label = (gray >> label_bit) & 1;
      real metric = 2.0 * level * s * r - real'(level * level) * s;
      side[label] = seen[label] ? log_add(side[label], metric) : metric;
      seen[label] = 1'b1;
    end
    return side[0] - side[1];
  endfunction

  function automatic int signed_sample(logic [15:0] value);
    return int'($signed(value));
  endfunction

  // Compares one output group with the exact LLRs of its input group
  task automatic check_group(group_t group);
    int bits = int'(group.modulation) + 1;
    real max_error = maxstar_error(group.correction);
    real bound = 2.0 * (bits - 1) * max_error + 2.0 * (real'((1 << bits) - 1) / 128.0 + 1.0 / 16.0);
    for (int symbol = 0; symbol < int'(group.count); symbol++) begin
      int scale = int'(group.symbols[64*symbol+32+:16]);
      int sample_i = signed_sample(group.symbols[64*symbol+:16]);
      int sample_q = signed_sample(group.symbols[64*symbol+16+:16]);
      for (int dimension = 0; dimension < 2; dimension++) begin
        int sample = (dimension == 0) ? sample_i : sample_q;
        for (int position = 0; position < bits; position++) begin
          int  byte_index = 2 * bits * symbol + bits * dimension + position;
          int  label_bit = bits - 1 - position;
          int  llr = int'($signed(out_llr[8*byte_index+:8]));
          real exact = exact_llr(sample, scale, bits, label_bit);
          real error = real'(llr) / 16.0 - exact;
          bit  accurate;
          if (llr == 127) accurate = exact >= 127.0 / 16.0 - bound;
          else if (llr == -127) accurate = exact <= -127.0 / 16.0 + bound;
          else accurate = llr != -128 && error <= bound && -error <= bound;
          llr_accuracy :
          assert (accurate)
          else
            $error(
                "tf_dmp: byte %0d is %0d, exact %f, bound %f (I %0d Q %0d s %0d, b %0d, mode %0d)",
                byte_index,
                llr,
                exact * 16.0,
                bound * 16.0,
                sample_i,
                sample_q,
                scale,
                bits,
                group.correction
            );
        end
      end
    end
  endtask

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
    end else begin
      if (out_valid && out_ready) begin
        group_t group;
        output_expected :
        assert (pending.size() > 0)
        else $error("tf_dmp: output group without an input group");
        if (pending.size() > 0) begin
          group = pending.pop_front();
          output_count :
          assert (out_count == 6'(int'(group.count) * 2 * (int'(group.modulation) + 1)))
          else
            $error(
                "tf_dmp: out_count %0d for %0d symbols of modulation %0d",
                out_count,
                group.count,
                group.modulation
            );
          output_owner_last :
          assert (out_owner == group.owner && out_last == group.last)
          else
            $error(
                "tf_dmp: owner %0d last %0d, sent %0d %0d",
                out_owner,
                out_last,
                group.owner,
                group.last
            );
          check_group(group);
        end
      end

      if (in_valid && in_ready) begin
        pending.push_back('{in_symbols, in_count, in_modulation, in_correction, in_owner, in_last});
      end
    end
  end

  // every modulation under every correction mode
  covergroup modulation_correction_cg with function sample (
      logic [2:0] modulation,
      logic [1:0] correction
  );
    modulation_cp: coverpoint modulation {
      bins qpsk = {3'd0}; bins qam16 = {3'd1}; bins qam64 = {3'd2}; bins qam256 = {3'd3};
      bins qam1024 = {3'd4};
    }
    correction_cp: coverpoint correction {
      bins max_log = {2'd0}; bins constant = {2'd1}; bins best_fit = {2'd2};
    }
    modulation_correction: cross modulation_cp, correction_cp;
  endgroup

  modulation_correction_cg modulation_correction_cover = new;

  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready) modulation_correction_cover.sample(in_modulation, in_correction);
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Input side, kept by the requester
  input_held :
  assert property (in_valid && !in_ready |=> in_valid);
  input_stable :
  assert property (in_valid && !in_ready |=> $stable(
      {in_symbols, in_count, in_modulation, in_correction, in_owner, in_last}
  ));
  input_count_range :
  assert property (in_valid |-> in_count >= 3'd1 && in_count <= 3'd4);
  input_modulation_range :
  assert property (in_valid |-> in_modulation <= 3'd4);
  input_known :
  assert property (!$isunknown({in_valid, in_ready}));

  // Output side
  output_held :
  assert property (out_valid && !out_ready |=> out_valid);
  output_stable :
  assert property (out_valid && !out_ready |=> $stable({out_llr, out_count, out_owner, out_last}));
  output_known :
  assert property (!$isunknown(out_valid));
  output_fields_known :
  assert property (out_valid |-> !$isunknown({out_count, out_owner, out_last}));

endmodule

bind tf_dmp tf_dmp_chk u_dmp_chk (.*);
