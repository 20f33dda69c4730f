// ============================================================================
// snd_regs.vh : APB register offsets and fields
// ============================================================================

localparam       APB_ADDR_W        = 12;
localparam       APB_DATA_W        = 32;

// Identification and modes
localparam [11:0] REG_ID             = 12'h000;
localparam [11:0] REG_MODE           = 12'h004;
localparam [11:0] REG_WB_DELAY       = 12'h008;

// Patrol scrub
localparam [11:0] REG_PATROL_CTRL    = 12'h010;
localparam [11:0] REG_PATROL_IVL     = 12'h014;
localparam [11:0] REG_PATROL_BASE_LO = 12'h018;
localparam [11:0] REG_PATROL_BASE_HI = 12'h01c;
localparam [11:0] REG_PATROL_LIM_LO  = 12'h020;
localparam [11:0] REG_PATROL_LIM_HI  = 12'h024;
localparam [11:0] REG_PATROL_POS_LO  = 12'h028;
localparam [11:0] REG_PATROL_POS_HI  = 12'h02c;
localparam [11:0] REG_PATROL_PASSES  = 12'h030;

// Device marks
localparam [11:0] REG_MARK0          = 12'h040;
localparam [11:0] REG_MARK1          = 12'h044;

// Interrupt
localparam [11:0] REG_IRQ_STATUS     = 12'h050;
localparam [11:0] REG_IRQ_ENABLE     = 12'h054;
localparam [11:0] REG_CE_THRESHOLD   = 12'h058;

// Error record FIFO
localparam [11:0] REG_LOG_STATUS     = 12'h060;
localparam [11:0] REG_LOG_POP        = 12'h064;
localparam [11:0] REG_LOG_DATA0      = 12'h068;
localparam [11:0] REG_LOG_DATA1      = 12'h06c;

// Retained line cache
localparam [11:0] REG_RETAIN_CTRL    = 12'h070;
localparam [11:0] REG_RETAIN_LOOKUP0 = 12'h074;
localparam [11:0] REG_RETAIN_HIT0    = 12'h078;
localparam [11:0] REG_RETAIN_LOOKUP1 = 12'h07c;
localparam [11:0] REG_RETAIN_HIT1    = 12'h080;

// Requester admission: class n at ADMIT_LIMIT, ADMIT_COUNT and ADMIT_HELD
// + 4n, requester 16n+i in bits 2i+1:2i of ADMIT_CLASS + 4n
localparam [11:0] REG_ADMIT_CTRL     = 12'h090;
localparam [11:0] REG_ADMIT_QUERY    = 12'h094;
localparam [11:0] REG_ADMIT_LIMIT    = 12'h0a0;
localparam [11:0] REG_ADMIT_COUNT    = 12'h0b0;
localparam [11:0] REG_ADMIT_HELD     = 12'h0c0;
localparam [11:0] REG_ADMIT_CLASS    = 12'h1c0;

// Counters: CE of subchannel s device d at REG_CE_COUNT + 4*(10*s+d)
localparam [11:0] REG_CE_COUNT       = 12'h100;
localparam [11:0] REG_UE_COUNT0      = 12'h180;
localparam [11:0] REG_UE_COUNT1      = 12'h184;

// Field positions and reset values
localparam ID_VALUE                  = 32'h534e_4401;
localparam MODE_STRICT               = 0;
localparam MODE_UE_ERROR             = 1;
localparam MODE_DEMAND_SCRUB         = 2;
localparam MODE_ECC_X8               = 3;
localparam MODE_RESET                = 32'h0000_0004;
localparam WB_DELAY_RESET            = 32'd64;
localparam MARK_DEVICE_LSB           = 0;
localparam MARK_VALID                = 8;

// Patrol: a channel line index is split over a LO and a HI register
localparam PATROL_CTRL_ENABLE        = 0;
localparam PATROL_CTRL_RESET         = 32'h0000_0000;
localparam PATROL_IVL_RESET          = 32'd4096;
localparam PATROL_BASE_RESET         = 34'h0_0000_0000;
localparam PATROL_LIM_RESET          = 34'h0_0000_0000;
localparam PATROL_HI_W               = 2;

// Interrupt
localparam IRQ_CE_THRESHOLD          = 0;
localparam IRQ_UE                    = 1;
localparam IRQ_ENABLE_RESET          = 32'h0000_0000;
localparam CE_THRESHOLD_RESET        = 32'h0000_ffff;

// Error record FIFO
localparam LOG_STATUS_COUNT_LSB      = 0;
localparam LOG_STATUS_COUNT_W        = 5;
localparam LOG_STATUS_OVERFLOW_LSB   = 16;
localparam LOG_DATA1_LINE_HI_LSB     = 0;
localparam LOG_DATA1_DEVICE_LSB      = 8;
localparam LOG_DATA1_UE              = 16;
localparam LOG_DATA1_PATROL          = 17;
localparam LOG_DATA1_X8              = 18;
localparam LOG_DATA1_VALID           = 31;

// Retained line cache
localparam RETAIN_CTRL_ENABLE        = 0;
localparam RETAIN_CTRL_MIN_OPS_LSB   = 8;
localparam RETAIN_CTRL_RESET         = 32'h0000_0200;

// Requester admission
localparam ADMIT_CTRL_ENABLE         = 0;
localparam ADMIT_CTRL_YIELD_OPS_LSB  = 8;
localparam ADMIT_CTRL_RESET          = 32'h0000_4000;
localparam ADMIT_QUERY_REQUESTER_LSB = 0;
localparam ADMIT_QUERY_CLASS_LSB     = 8;
localparam ADMIT_QUERY_COUNT_LSB     = 16;
localparam ADMIT_QUERY_RESET         = 32'h0000_0000;
localparam ADMIT_LIMIT_REQ_LSB       = 0;
localparam ADMIT_LIMIT_CLASS_LSB     = 11;
localparam ADMIT_LIMIT_LINES_LSB     = 22;
localparam ADMIT_LIMIT_RESET         = 32'h3fff_ffff;
localparam ADMIT_CLASS_RESET         = 32'h0000_0000;
