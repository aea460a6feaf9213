// Types and hash functions shared by the tf_dma testbench and its memory
package tf_dma_tb_pkg;

  typedef struct {
    longint beat;
    logic [255:0] data;
    logic [31:0] strb;
    logic [1:0] resp;
    logic [2:0] user;
  } beat_t;

  function automatic logic [31:0] mix(input longint value, input int salt);
    logic [63:0] x;
    x = value ^ (64'(salt) * 64'h9e37_79b9_7f4a_7c15);
    x = (x ^ (x >> 31)) * 64'hbf58_476d_1ce4_e5b9;
    x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
    return x[31:0] ^ x[63:32];
  endfunction

  function automatic logic [255:0] pattern(input longint beat);
    logic [255:0] value;
    for (int word = 0; word < 8; word++) value[32*word+:32] = mix(beat, word + 1);
    return value;
  endfunction

  // Every period-th beat on average answers SLVERR or DECERR
  function automatic logic [1:0] beat_error(input longint beat, input bit is_write,
                                            input int period);
    logic [31:0] hash;
    if (period == 0) return 2'b00;
    hash = mix(beat, is_write ? 101 : 103);
    if (hash % period != 0) return 2'b00;
    return hash[20] ? 2'b11 : 2'b10;
  endfunction

endpackage
