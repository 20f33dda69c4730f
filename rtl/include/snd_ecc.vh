// ============================================================================
// snd_ecc.vh : chipkill code constants
// ============================================================================

// RS(10,8) over GF(2^8), x^8+x^4+x^3+x^2+1, roots alpha^0 and alpha^1
localparam [8:0] GF_POLY     = 9'h11d;
localparam       SYMS        = 10;
localparam       CODEWORDS   = 8;
localparam       DEV_W       = 4;
localparam       SYM_W       = 8;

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

// Poison pattern. Byte j of each share goes to codeword j on data device 0
// and check devices 8 and 9, so S1 = 0 and S0 = K_j = alpha^j + alpha^(j+1).
// Distinct K_j keep a value repeated across codewords from looking
// correctable. A third device carries a share because a two-device pattern
// with one device stuck at its unpoisoned symbol is a single-device error.
// The decoder strips the device 0 share from the data of a poisoned line.
localparam [63:0] POISON_DEV0 = 64'h6108ea5b01191406;
localparam [63:0] POISON_DEV8 = 64'h5103cdccea232b77;
localparam [63:0] POISON_DEV9 = 64'hadcb47a7f3363972;
localparam [63:0] POISON_S0   = 64'h9dc06030180c0603;   // K_j
