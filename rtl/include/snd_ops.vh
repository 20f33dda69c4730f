// ============================================================================
// snd_ops.vh : atomic ops, sizes, statuses and request kinds
// ============================================================================

// Atomic op codes
localparam [3:0] OP_SWAP      = 4'd0;
localparam [3:0] OP_ADD       = 4'd1;
localparam [3:0] OP_AND       = 4'd2;
localparam [3:0] OP_OR        = 4'd3;
localparam [3:0] OP_XOR       = 4'd4;
localparam [3:0] OP_MIN       = 4'd5;
localparam [3:0] OP_MAX       = 4'd6;
localparam [3:0] OP_MINU      = 4'd7;
localparam [3:0] OP_MAXU      = 4'd8;
localparam [3:0] OP_CAS       = 4'd9;
localparam [3:0] OP_FADD      = 4'd10;
localparam [3:0] OP_VFADD32   = 4'd11;  // vector reduce, 16 binary32 lanes
localparam [3:0] OP_VFADDBF16 = 4'd12;  // vector reduce, 32 bfloat16 lanes

// Operand size, log2 of the byte count
localparam [2:0] SIZE_4  = 3'd2;
localparam [2:0] SIZE_8  = 3'd3;
localparam [2:0] SIZE_16 = 3'd4;
localparam [2:0] SIZE_64 = 3'd6;  // vector reduce ops only

// Atomic response status
localparam [1:0] ST_OKAY   = 2'd0;
localparam [1:0] ST_POISON = 2'd1;
localparam [1:0] ST_SLVERR = 2'd2;
localparam [1:0] ST_DECERR = 2'd3;

// AXI response codes
localparam [1:0] RESP_OKAY   = 2'b00;
localparam [1:0] RESP_SLVERR = 2'b10;

// AXI burst types
localparam [1:0] BURST_FIXED = 2'b00;
localparam [1:0] BURST_INCR  = 2'b01;
localparam [1:0] BURST_WRAP  = 2'b10;

// Request kinds at the tracker
localparam       KIND_W      = 3;
localparam [2:0] KIND_READ   = 3'd0;
localparam [2:0] KIND_PWRITE = 3'd1;
localparam [2:0] KIND_FWRITE = 3'd2;
localparam [2:0] KIND_AMO    = 3'd3;
localparam [2:0] KIND_SCRUB  = 3'd4;

// Tracker sources, in arbiter order
localparam [1:0] SRC_AMO     = 2'd0;
localparam [1:0] SRC_READ    = 2'd1;
localparam [1:0] SRC_WRITE   = 2'd2;
localparam [1:0] SRC_SCRUB   = 2'd3;
