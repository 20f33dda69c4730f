// ============================================================================
// snd_pipe.vh : line pipeline states and field layouts
// ============================================================================

// Tracker entry states
localparam ENT_ST_W = 3;
localparam [ENT_ST_W-1:0] ENT_FREE = 3'd0;
localparam [ENT_ST_W-1:0] ENT_FILL = 3'd1;  // read pending or in flight
localparam [ENT_ST_W-1:0] ENT_READY = 3'd2;  // line in a buffer, ops waiting for a context
localparam [ENT_ST_W-1:0] ENT_RUN = 3'd3;  // line in a context, or on its way there
localparam [ENT_ST_W-1:0] ENT_IDLE = 3'd4;  // dirty line in a buffer, queue empty
localparam [ENT_ST_W-1:0] ENT_WB_WAIT = 3'd5;  // write-back decided, until its completion
localparam [ENT_ST_W-1:0] ENT_REREAD = 3'd6;  // needs a buffer and a fresh read

// Context states
localparam CTX_ST_W = 2;
localparam [CTX_ST_W-1:0] CTX_FREE = 2'd0;
localparam [CTX_ST_W-1:0] CTX_WAIT = 2'd1;  // loaded, line not yet arrived
localparam [CTX_ST_W-1:0] CTX_RUN = 2'd2;
localparam [CTX_ST_W-1:0] CTX_WB = 2'd3;  // line waits for the encoder

// Actions granted to a context that ends
localparam END_W = 2;
localparam [END_W-1:0] END_RELEASE = 2'd0;
localparam [END_W-1:0] END_WB = 2'd1;
localparam [END_W-1:0] END_SAVE = 2'd2;

// Sources of a line arriving in a context
localparam LN_SRC_W = 2;
localparam [LN_SRC_W-1:0] LN_FILL = 2'd0;
localparam [LN_SRC_W-1:0] LN_BANK0 = 2'd1;
localparam [LN_SRC_W-1:0] LN_BANK1 = 2'd2;

// Op payload in the pool
localparam PAY_KIND_LSB = 0;
localparam PAY_OFFSET_LSB = PAY_KIND_LSB + KIND_W;
localparam PAY_OP_LSB = PAY_OFFSET_LSB + OFFSET_W;
localparam PAY_SIZE_LSB = PAY_OP_LSB + OP_W;
localparam PAY_REF_LSB = PAY_SIZE_LSB + SIZE_W;
localparam PAY_STORE_LSB = PAY_REF_LSB + TAG_W;
localparam PAY_OPND0_LSB = PAY_STORE_LSB + STORE_W;
localparam PAY_OPND1_LSB = PAY_OPND0_LSB + OPND_W;
localparam PAY_SRC_LSB = PAY_OPND1_LSB + OPND_W;
localparam PAY_CLASS_LSB = PAY_SRC_LSB + SRC_W;
localparam PAY_W = PAY_CLASS_LSB + CLASS_W;

// Queued op in a context: payload and its pool slot
localparam QOP_SLOT_LSB = PAY_W;
localparam QOP_W = PAY_W + SLOT_W;

// Write data store word
localparam STW_DATA_LSB = 0;
localparam STW_STRB_LSB = LINE_W;
localparam STW_W = LINE_W + STRB_W;

// Sequencer sizes
localparam OPQ_DEPTH = 3;  // ops fetched ahead per context
localparam OPQ_CNT_W = 2;
localparam TAKEN_W = 7;  // ops taken by a context, saturating
localparam RSPQ_DEPTH = 8;
localparam RSPQ_CNT_W = 4;
localparam RSP_W = SRC_W + CLASS_W + TAG_W + OPND_W + STATUS_W;
localparam FP_STAGES = 3;

// Scrubber weight: cycles a waiting scrub request yields before it must win
localparam SCRUB_WAIT = 15;
localparam SCRUB_WAIT_W = 4;

// Entry and write-out bookkeeping
localparam FREE_CNT_W = 7;  // 0..64 buffers
localparam ENT_CNT_W = 8;  // 0..128 entries
localparam WSLOT_W = 3;  // 0..WRQ_DEPTH write-out slots
localparam IDLE_CNT_W = 16;
localparam REL_CNT_W = 4;  // buffers released in one cycle

// Decoder stages a fill is tracked through
localparam DEC_STAGES = 3;

// Line buffer banks, picked by the low buffer index bit
localparam BANKS = 2;
localparam ROW_W = BUF_W - 1;
localparam ROWS = BUFFERS / BANKS;

// Write-pending table: write command ids are its slots
localparam WP_SLOTS = 128;
localparam WP_W = 7;
