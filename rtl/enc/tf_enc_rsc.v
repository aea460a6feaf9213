// Constituent encoder, eight steps per cycle
module tf_enc_rsc (
    input        rsc_code,
    input  [3:0] rsc_state,
    input  [7:0] rsc_bits,
    output [7:0] rsc_parity,
    output [3:0] rsc_next_state,
    output [3:0] rsc_tail_systematic,
    output [3:0] rsc_tail_parity
);

  `include "tf_defs.vh"

  localparam STEPS = 8;

  // Taps of the register cells, state s = d1 + 2 d2 + 4 d3 + 8 d4 with d1 the
  // newest. Each code uses only some of the cells.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic feedback;
    input code;
    input [3:0] state;
    begin
      if (code == TF_CODE_CCSDS) begin
        feedback = state[2] ^ state[3];
      end else begin
        feedback = state[1] ^ state[2];
      end
    end
  endfunction

  function automatic cell_parity;
    input code;
    input [3:0] state;
    begin
      if (code == TF_CODE_CCSDS) begin
        cell_parity = state[0] ^ state[2] ^ state[3];
      end else begin
        cell_parity = state[0] ^ state[2];
      end
    end
  endfunction

  function automatic [3:0] shift_in;
    input code;
    input [3:0] state;
    input bit_in;
    begin
      shift_in = {state[2:0], bit_in};
      if (code == TF_CODE_LTE) begin
        shift_in[3] = 1'b0;
      end
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  reg     [3:0] step_state;
  reg     [7:0] step_parity;
  reg     [3:0] tail_state;
  reg     [3:0] tail_systematic;
  reg     [3:0] tail_parity;
  reg           step_feedback;
  integer       step;
  integer       tail_step;

  // information steps
  always @(*) begin
    step_state = rsc_state;
    for (step = 0; step < STEPS; step = step + 1) begin
      step_feedback = rsc_bits[step] ^ feedback(rsc_code, step_state);
      step_parity[step] = step_feedback ^ cell_parity(rsc_code, step_state);
      step_state = shift_in(rsc_code, step_state, step_feedback);
    end
  end

  // termination, input equal to the feedback so that a = 0
  always @(*) begin
    tail_state = rsc_state;
    for (tail_step = 0; tail_step < TF_TAIL_STEPS; tail_step = tail_step + 1) begin
      tail_systematic[tail_step] = feedback(rsc_code, tail_state);
      tail_parity[tail_step] = cell_parity(rsc_code, tail_state);
      tail_state = shift_in(rsc_code, tail_state, 1'b0);
    end
  end

  assign rsc_parity = step_parity;
  assign rsc_next_state = step_state;
  assign rsc_tail_systematic = tail_systematic;
  assign rsc_tail_parity = tail_parity;

endmodule
