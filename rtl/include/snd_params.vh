// ============================================================================
// snd_params.vh : engine sizes and field widths
// ============================================================================

// Addresses
localparam ADDR_W        = 40;
localparam LINE_BYTES    = 64;
localparam LINE_W        = 512;
localparam STRB_W        = 64;
localparam OFFSET_W      = 6;
localparam CH_LINE_W     = 34;   // channel line index, addr[39:6]
localparam SUB_LINE_W    = 33;   // subchannel line address, addr[39:7]
localparam SUB_SEL_BIT   = 6;    // address bit that picks the pipeline

// AXI4 slave
localparam AXI_ID_W      = 8;
localparam AXI_DATA_W    = 512;
localparam AXI_STRB_W    = 64;
localparam AXI_LEN_W     = 8;
localparam AXI_SIZE_W    = 3;
localparam AXI_BURST_W   = 2;
localparam AXI_RESP_W    = 2;
localparam AXI_CACHE_W   = 4;
localparam AXI_PROT_W    = 3;
localparam AXI_QOS_W     = 4;

// Atomic channel
localparam TAG_W         = 10;
localparam OP_W          = 4;
localparam SIZE_W        = 3;
localparam OPND_W        = 128;
localparam LANE_BYTES    = 16;
localparam STATUS_W      = 2;

// Scheduler interface
localparam CW_W          = 640;
localparam BEATS         = 16;
localparam BEAT_W        = 40;
localparam DEVICES       = 10;
localparam CREDIT_W      = 8;
localparam SCH_ID_W      = 7;    // read IDs are tracker entries, write IDs write-pending slots
localparam WRQ_DEPTH     = 4;
localparam SRVQ_DEPTH    = 2;    // codewords served by the retained line cache, waiting for the decoder
localparam SRVQ_CNT_W    = 2;

// Per-pipeline resources
localparam ENTRIES       = 128;
localparam ENTRY_W       = 7;
localparam BUFFERS       = 64;
localparam BUF_W         = 6;
localparam SLOTS         = 512;
localparam SLOT_W        = 9;
localparam QLEN_W        = 10;
localparam STORE_ENTRIES = 128;
localparam STORE_W       = 7;
localparam VEC_STORE_MAX = 96;   // store entries that vector ops may hold
localparam VEC_CNT_W     = 7;
localparam CONTEXTS      = 4;
localparam CTX_W         = 2;
localparam ROB_SLOTS     = 80;
localparam ROB_W         = 7;
localparam BUF_LOW_MARK  = 8;    // write back idle lines early below this many free buffers
localparam CTX_OP_LIMIT  = 64;   // ops before a context yields to a waiting line

// Retained line cache, per pipeline
localparam RETAIN_LINES  = 16;
localparam RETAIN_W      = 4;
localparam RETAIN_OPS_W  = 8;
localparam RETAIN_CNT_W  = 32;

// Requester admission
localparam SRC_W         = 8;
localparam REQUESTERS    = 256;
localparam CLASSES       = 4;
localparam CLASS_W       = 2;
localparam ADMIT_CNT_W   = 11;   // outstanding atomics, 0..2047, never wraps
localparam LINES_LIM_W   = 8;    // LINES limit field
localparam YIELD_W       = 7;    // YIELD_OPS field
localparam HELD_W        = 32;
localparam CLASS_DEPTH   = 4;    // places of one class intake per pipeline

// Configuration
localparam WB_DELAY_W    = 16;
localparam PATROL_IVL_W  = 24;
localparam CE_COUNT_W    = 16;
localparam LOG_DEPTH     = 16;

// APB4
localparam APB_STRB_W    = 4;
localparam APB_PROT_W    = 3;

// Atomic and AXI datapaths
localparam FP_W          = 64;
localparam ROB_REF_W     = ROB_W + 1;  // pipeline bit and reorder slot

// Management links
localparam SUBCHANNELS   = 2;
localparam CE_COUNTERS   = 20;   // one per device of each subchannel
localparam IRQ_W         = 2;
localparam PASSES_W      = 32;
