// ============================================================================
// snd_ecc.vh : chipkill code constants
// ============================================================================

// RS(10,8) over GF(2^8), x^8+x^4+x^3+x^2+1, roots alpha^0 and alpha^1
localparam [8:0] GF_POLY     = 9'h11d;
localparam       SYMS        = 10;
localparam       CODEWORDS   = 8;
localparam       DEV_W       = 4;

// Polynomial position of each device: data devices 0..7 sit at x^9..x^2,
// check devices 8 and 9 at x^1 and x^0. Device k is position 9-k for k<8.
localparam [3:0] POS_DEV8    = 4'd1;
localparam [3:0] POS_DEV9    = 4'd0;

// Decoder status
localparam       DEC_W         = 2;
localparam [1:0] DEC_CLEAN     = 2'd0;
localparam [1:0] DEC_CORRECTED = 2'd1;
localparam [1:0] DEC_UE        = 2'd2;
localparam [1:0] DEC_POISON    = 2'd3;

// Poison pattern. Codeword j gets alpha^j added to device 8 and alpha^(j+1)
// added to device 9, which gives S1 = 0 and S0 = K_j = alpha^j + alpha^(j+1).
// The K_j are distinct, so no error that repeats a value across codewords
// can turn a poisoned line into a correctable one.
localparam [63:0] POISON_DEV8 = 64'h8040201008040201;   // byte j = alpha^j
localparam [63:0] POISON_DEV9 = 64'h1d80402010080402;   // byte j = alpha^(j+1)
localparam [63:0] POISON_S0   = 64'h9dc06030180c0603;   // byte j = K_j
