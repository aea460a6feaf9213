// Trellis functions of both codes, included after tf_defs.vh

function integer trellis_memory;
  input integer code_id;
  trellis_memory = (code_id == 0) ? 3 : 4;
endfunction

function integer trellis_feedback;
  input integer code_id;
  input integer state_id;
  if (code_id == 0) trellis_feedback = ((state_id >> 1) ^ (state_id >> 2)) & 1;
  else trellis_feedback = ((state_id >> 2) ^ (state_id >> 3)) & 1;
endfunction

function integer trellis_taps;
  input integer code_id;
  input integer state_id;
  if (code_id == 0) trellis_taps = (state_id ^ (state_id >> 2)) & 1;
  else trellis_taps = (state_id ^ (state_id >> 2) ^ (state_id >> 3)) & 1;
endfunction

function integer trellis_next;
  input integer code_id;
  input integer state_id;
  input integer bit_u;
  integer feedback;
  begin
    feedback = bit_u ^ trellis_feedback(code_id, state_id);
    trellis_next = ((state_id << 1) | feedback) & ((1 << trellis_memory(code_id)) - 1);
  end
endfunction

function integer trellis_parity;
  input integer code_id;
  input integer state_id;
  input integer bit_u;
  trellis_parity = bit_u ^ trellis_feedback(code_id, state_id) ^ trellis_taps(code_id, state_id);
endfunction

// Predecessor of next_state whose oldest cell is oldest
function integer trellis_previous;
  input integer code_id;
  input integer next_state;
  input integer oldest;
  trellis_previous = (next_state >> 1) | (oldest << (trellis_memory(code_id) - 1));
endfunction

// Input bit of the branch from state_id into next_state
function integer trellis_input;
  input integer code_id;
  input integer state_id;
  input integer next_state;
  trellis_input = (next_state & 1) ^ trellis_feedback(code_id, state_id);
endfunction

// States 8 to 15 take the CCSDS wiring in the 8-state mode, where their
// metrics are unused.
function integer trellis_code;
  input integer code_id;
  input integer state_id;
  trellis_code = (state_id >= 8) ? 1 : code_id;
endfunction
