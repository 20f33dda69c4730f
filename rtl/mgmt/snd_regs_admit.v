// ============================================================================
// snd_regs_admit.v : admission registers of the register file
// ============================================================================

module snd_regs_admit (
    clk,
    rst_n,
    apb_paddr,
    apb_pwdata,
    byte_we,
    write_any,
    hit,
    rdata,
    cfg_admit_enable,
    cfg_yield_ops,
    cfg_limit_req,
    cfg_limit_class,
    cfg_limit_lines,
    cfg_class,
    admit_held_clear,
    admit_query_src,
    admit_class_count,
    admit_held_count,
    admit_query_count,
    admit_query_class
);

  `include "snd_params.vh"
  `include "snd_regs.vh"

  input wire clk;
  input wire rst_n;

  // Access of the register file
  input wire [APB_ADDR_W-1:0] apb_paddr;
  input wire [APB_DATA_W-1:0] apb_pwdata;
  input wire [APB_STRB_W-1:0] byte_we;
  input wire write_any;

  // Decode and read data of the setup phase, registered by the register file
  output wire hit;
  output reg [APB_DATA_W-1:0] rdata;

  // Settings
  output wire cfg_admit_enable;
  output wire [YIELD_W-1:0] cfg_yield_ops;
  output wire [CLASSES*ADMIT_CNT_W-1:0] cfg_limit_req;
  output wire [CLASSES*ADMIT_CNT_W-1:0] cfg_limit_class;
  output wire [CLASSES*LINES_LIM_W-1:0] cfg_limit_lines;
  output wire [REQUESTERS*CLASS_W-1:0] cfg_class;
  output wire [CLASSES-1:0] admit_held_clear;
  output wire [SRC_W-1:0] admit_query_src;

  // Counts of the admission unit
  input wire [CLASSES*ADMIT_CNT_W-1:0] admit_class_count;
  input wire [CLASSES*HELD_W-1:0] admit_held_count;
  input wire [ADMIT_CNT_W-1:0] admit_query_count;
  input wire [CLASS_W-1:0] admit_query_class;

  // Admission blocks: one word per class at ADMIT_LIMIT, ADMIT_COUNT and
  // ADMIT_HELD, and the 16 words of the class table at ADMIT_CLASS
  localparam LIMIT_W = 2 * ADMIT_CNT_W + LINES_LIM_W;
  localparam CLASS_BLOCK_LSB = CLASS_W + 2;
  localparam TABLE_REGS = REQUESTERS * CLASS_W / APB_DATA_W;
  localparam TABLE_SLOT_W = 4;
  localparam TABLE_BLOCK_LSB = TABLE_SLOT_W + 2;

  // ==========================================================================
  // Address decode
  // ==========================================================================

  wire regs_hit_admit_ctrl = (apb_paddr == REG_ADMIT_CTRL);
  wire regs_hit_admit_query = (apb_paddr == REG_ADMIT_QUERY);

  wire regs_word = (apb_paddr[1:0] == 2'b00);
  wire [CLASS_W-1:0] regs_class_slot = apb_paddr[CLASS_BLOCK_LSB-1:2];
  wire [TABLE_SLOT_W-1:0] regs_table_slot = apb_paddr[TABLE_BLOCK_LSB-1:2];
  wire regs_hit_admit_limit = regs_word &&
      (apb_paddr[APB_ADDR_W-1:CLASS_BLOCK_LSB] == REG_ADMIT_LIMIT[APB_ADDR_W-1:CLASS_BLOCK_LSB]);
  wire regs_hit_admit_count = regs_word &&
      (apb_paddr[APB_ADDR_W-1:CLASS_BLOCK_LSB] == REG_ADMIT_COUNT[APB_ADDR_W-1:CLASS_BLOCK_LSB]);
  wire regs_hit_admit_held = regs_word &&
      (apb_paddr[APB_ADDR_W-1:CLASS_BLOCK_LSB] == REG_ADMIT_HELD[APB_ADDR_W-1:CLASS_BLOCK_LSB]);
  wire regs_hit_admit_table = regs_word &&
      (apb_paddr[APB_ADDR_W-1:TABLE_BLOCK_LSB] == REG_ADMIT_CLASS[APB_ADDR_W-1:TABLE_BLOCK_LSB]);

  assign hit = regs_hit_admit_ctrl || regs_hit_admit_query || regs_hit_admit_limit || regs_hit_admit_count ||
      regs_hit_admit_held || regs_hit_admit_table;

  // ==========================================================================
  // Admission settings
  // ==========================================================================

  reg                          regs_admit_enable_q;
  reg [           YIELD_W-1:0] regs_yield_ops_q;
  reg [             SRC_W-1:0] regs_query_src_q;
  reg [   CLASSES*LIMIT_W-1:0] regs_admit_limit_q;
  reg [REQUESTERS*CLASS_W-1:0] regs_class_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_admit_enable_q <= ADMIT_CTRL_RESET[ADMIT_CTRL_ENABLE];
      regs_yield_ops_q    <= ADMIT_CTRL_RESET[ADMIT_CTRL_YIELD_OPS_LSB+:YIELD_W];
    end else if (regs_hit_admit_ctrl) begin
      if (byte_we[0]) begin
        regs_admit_enable_q <= apb_pwdata[ADMIT_CTRL_ENABLE];
      end
      if (byte_we[1]) begin
        regs_yield_ops_q <= apb_pwdata[ADMIT_CTRL_YIELD_OPS_LSB+:YIELD_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_query_src_q <= ADMIT_QUERY_RESET[ADMIT_QUERY_REQUESTER_LSB+:SRC_W];
    end else if (regs_hit_admit_query && byte_we[0]) begin
      regs_query_src_q <= apb_pwdata[ADMIT_QUERY_REQUESTER_LSB+:SRC_W];
    end
  end

  // Limits of each class, and the class table, written byte by byte
  wire [APB_DATA_W-1:0] regs_bit_we = {{8{byte_we[3]}}, {8{byte_we[2]}}, {8{byte_we[1]}}, {8{byte_we[0]}}};

  genvar n;
  generate
    for (n = 0; n < CLASSES; n = n + 1) begin : g_limit
      wire [LIMIT_W-1:0] limit = regs_admit_limit_q[n*LIMIT_W+:LIMIT_W];
      wire [LIMIT_W-1:0] lanes = regs_bit_we[LIMIT_W-1:0];
      localparam [CLASS_W-1:0] SLOT = n;
      wire write = regs_hit_admit_limit && (regs_class_slot == SLOT);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_admit_limit_q[n*LIMIT_W+:LIMIT_W] <= ADMIT_LIMIT_RESET[LIMIT_W-1:0];
        end else if (write) begin
          regs_admit_limit_q[n*LIMIT_W+:LIMIT_W] <= (limit & ~lanes) | (apb_pwdata[LIMIT_W-1:0] & lanes);
        end
      end
    end

    for (n = 0; n < TABLE_REGS; n = n + 1) begin : g_table
      wire [APB_DATA_W-1:0] entries = regs_class_q[n*APB_DATA_W+:APB_DATA_W];
      localparam [TABLE_SLOT_W-1:0] SLOT = n;
      wire write = regs_hit_admit_table && (regs_table_slot == SLOT);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_class_q[n*APB_DATA_W+:APB_DATA_W] <= ADMIT_CLASS_RESET[APB_DATA_W-1:0];
        end else if (write) begin
          regs_class_q[n*APB_DATA_W+:APB_DATA_W] <= (entries & ~regs_bit_we) | (apb_pwdata & regs_bit_we);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Held counter clears
  // ==========================================================================

  // A write with any byte strobe set clears the class's count, whatever the
  // data
  genvar h;
  generate
    for (h = 0; h < CLASSES; h = h + 1) begin : g_held_clear
      localparam [CLASS_W-1:0] SLOT = h;
      assign admit_held_clear[h] = write_any && regs_hit_admit_held && (regs_class_slot == SLOT);
    end
  endgenerate

  // ==========================================================================
  // Read data
  // ==========================================================================

  // Words of the addressed class and table register
  reg [LIMIT_W-1:0] regs_admit_limit_value;
  reg [ADMIT_CNT_W-1:0] regs_count_value;
  reg [HELD_W-1:0] regs_held_value;
  reg [APB_DATA_W-1:0] regs_table_value;
  integer c;
  always @(*) begin
    regs_admit_limit_value = {LIMIT_W{1'b0}};
    regs_count_value       = {ADMIT_CNT_W{1'b0}};
    regs_held_value        = {HELD_W{1'b0}};
    regs_table_value       = {APB_DATA_W{1'b0}};
    for (c = 0; c < CLASSES; c = c + 1) begin
      if (regs_class_slot == c[CLASS_W-1:0]) begin
        regs_admit_limit_value = regs_admit_limit_q[c*LIMIT_W+:LIMIT_W];
        regs_count_value       = admit_class_count[c*ADMIT_CNT_W+:ADMIT_CNT_W];
        regs_held_value        = admit_held_count[c*HELD_W+:HELD_W];
      end
    end
    for (c = 0; c < TABLE_REGS; c = c + 1) begin
      if (regs_table_slot == c[TABLE_SLOT_W-1:0]) begin
        regs_table_value = regs_class_q[c*APB_DATA_W+:APB_DATA_W];
      end
    end
  end

  // Combinational, as the other words of the read mux
  always @(*) begin
    rdata = {APB_DATA_W{1'b0}};
    if (regs_hit_admit_ctrl) begin
      rdata[ADMIT_CTRL_ENABLE]                 = regs_admit_enable_q;
      rdata[ADMIT_CTRL_YIELD_OPS_LSB+:YIELD_W] = regs_yield_ops_q;
    end
    if (regs_hit_admit_query) begin
      rdata[ADMIT_QUERY_REQUESTER_LSB+:SRC_W]   = regs_query_src_q;
      rdata[ADMIT_QUERY_CLASS_LSB+:CLASS_W]     = admit_query_class;
      rdata[ADMIT_QUERY_COUNT_LSB+:ADMIT_CNT_W] = admit_query_count;
    end
    if (regs_hit_admit_limit) begin
      rdata[LIMIT_W-1:0] = regs_admit_limit_value;
    end
    if (regs_hit_admit_count) begin
      rdata[ADMIT_CNT_W-1:0] = regs_count_value;
    end
    if (regs_hit_admit_held) begin
      rdata = regs_held_value;
    end
    if (regs_hit_admit_table) begin
      rdata = regs_table_value;
    end
  end

  // ==========================================================================
  // Configuration outputs
  // ==========================================================================

  assign cfg_admit_enable = regs_admit_enable_q;
  assign cfg_yield_ops    = regs_yield_ops_q;
  assign cfg_class        = regs_class_q;
  assign admit_query_src  = regs_query_src_q;

  genvar l;
  generate
    for (l = 0; l < CLASSES; l = l + 1) begin : g_limit_out
      wire [LIMIT_W-1:0] limit = regs_admit_limit_q[l*LIMIT_W+:LIMIT_W];

      assign cfg_limit_req[l*ADMIT_CNT_W+:ADMIT_CNT_W]   = limit[ADMIT_LIMIT_REQ_LSB+:ADMIT_CNT_W];
      assign cfg_limit_class[l*ADMIT_CNT_W+:ADMIT_CNT_W] = limit[ADMIT_LIMIT_CLASS_LSB+:ADMIT_CNT_W];
      assign cfg_limit_lines[l*LINES_LIM_W+:LINES_LIM_W] = limit[ADMIT_LIMIT_LINES_LSB+:LINES_LIM_W];
    end
  endgenerate

endmodule
