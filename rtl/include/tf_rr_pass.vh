// Fill passes and the fold store

localparam [2:0] RR_PASS_LOAD_CB = 3'd0;
localparam [2:0] RR_PASS_FILL_CB = 3'd1;
localparam [2:0] RR_PASS_OUT_CB = 3'd2;
localparam [2:0] RR_PASS_LOAD_NAT = 3'd3;
localparam [2:0] RR_PASS_FILL_NAT = 3'd4;
localparam [2:0] RR_PASS_BACK_CB = 3'd5;

// A store row holds 32 running sums, row r indices 32 r to 32 r + 31. The
// 512 rows sit in four sets of four banks of 128 x 64 bits, row r in set
// r[8:7] at address r[6:0].
localparam RR_FOLD_ROWS = 512;
localparam RR_FOLD_ROW_WIDTH = 9;
localparam RR_FOLD_SETS = 4;
localparam RR_FOLD_BANKS = 16;
localparam RR_FOLD_BANK_DEPTH = 128;
localparam RR_FOLD_ADDRESS_WIDTH = 7;

// The fold takes jobs of up to 16,384 non-null positions
localparam [15:0] RR_FOLD_MAX = 16'd16384;
