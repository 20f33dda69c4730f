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

// x8 geometry: DQ q of a nibble holds symbol bits q and q+4
localparam               DQS_PER_NIBBLE = 4;
localparam [SYM_W-1:0]   DQ_BITS        = 8'h11;
