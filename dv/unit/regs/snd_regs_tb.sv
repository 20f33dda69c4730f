// ============================================================================
// snd_regs_tb.sv : APB register file against a register model
// ============================================================================

module snd_regs_tb;

  `include "snd_regs.vh"

  localparam int WATCHDOG_CYCLES = 40000;
  localparam int DEVICES = 10;

  logic        clk = 1'b0;
  logic        rst_n;
  int          cycle = 0;
  int          errors = 0;
  int          transfers = 0;
  int          error_responses = 0;
  int          x8_record_reads = 0;
  int          x8_mode_changes = 0;
  int          query_reads = 0;
  int          held_clears = 0;
  int          held_saturated = 0;

  logic        apb_psel;
  logic        apb_penable;
  logic        apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [ 3:0] apb_pstrb;
  logic        apb_pready;
  logic [31:0] apb_prdata;
  logic        apb_pslverr;
  logic        cfg_strict;
  logic        cfg_ue_error;
  logic        cfg_demand_scrub;
  logic        cfg_ecc_x8;
  logic [15:0] cfg_wb_delay;
  logic        cfg_mark0_valid;
  logic [ 3:0] cfg_mark0_device;
  logic        cfg_mark1_valid;
  logic [ 3:0] cfg_mark1_device;
  logic        cfg_retain_enable;
  logic [ 7:0] cfg_retain_min_ops;
  logic [ 1:0] ret_lookup;
  logic [ 1:0] ret_hit;

  logic         cfg_patrol_enable;
  logic [ 23:0] cfg_patrol_interval;
  logic [ 33:0] cfg_patrol_base;
  logic [ 33:0] cfg_patrol_limit;
  logic         cmd_patrol_restart;
  logic         cmd_passes_clear;
  logic [ 33:0] scr_pos;
  logic [ 31:0] scr_passes;
  logic [ 15:0] cfg_ce_threshold;
  logic [  1:0] cfg_irq_enable;
  logic [  1:0] cmd_irq_clear;
  logic [ 19:0] cmd_ce_clear;
  logic [  1:0] cmd_ue_clear;
  logic         cmd_log_pop;
  logic         cmd_overflow_clear;
  logic [  1:0] log_irq_status;
  logic [319:0] log_ce_count;
  logic [ 31:0] log_ue_count;
  logic [  4:0] log_count;
  logic [ 15:0] log_overflow;
  logic         log_head_valid;
  logic [ 33:0] log_head_line;
  logic [  3:0] log_head_device;
  logic         log_head_ue;
  logic         log_head_patrol;
  logic         log_head_x8;

  logic           cfg_admit_enable;
  logic [    6:0] cfg_yield_ops;
  logic [   43:0] cfg_limit_req;
  logic [   43:0] cfg_limit_class;
  logic [   31:0] cfg_limit_lines;
  logic [  511:0] cfg_class;
  logic [    3:0] admit_held_clear;
  logic [    7:0] admit_query_src;
  logic [   43:0] admit_class_count;
  logic [  127:0] admit_held_count;
  logic [   10:0] admit_query_count;
  logic [    1:0] admit_query_class;

  snd_regs u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_paddr       (apb_paddr),
      .apb_pwdata      (apb_pwdata),
      .apb_pstrb       (apb_pstrb),
      .apb_pready      (apb_pready),
      .apb_prdata      (apb_prdata),
      .apb_pslverr     (apb_pslverr),
      .cfg_strict      (cfg_strict),
      .cfg_ue_error    (cfg_ue_error),
      .cfg_demand_scrub(cfg_demand_scrub),
      .cfg_ecc_x8      (cfg_ecc_x8),
      .cfg_wb_delay    (cfg_wb_delay),
      .cfg_mark0_valid (cfg_mark0_valid),
      .cfg_mark0_device(cfg_mark0_device),
      .cfg_mark1_valid (cfg_mark1_valid),
      .cfg_mark1_device(cfg_mark1_device),
      .cfg_retain_enable  (cfg_retain_enable),
      .cfg_retain_min_ops (cfg_retain_min_ops),
      .ret_lookup         (ret_lookup),
      .ret_hit            (ret_hit),
      .cfg_patrol_enable  (cfg_patrol_enable),
      .cfg_patrol_interval(cfg_patrol_interval),
      .cfg_patrol_base    (cfg_patrol_base),
      .cfg_patrol_limit   (cfg_patrol_limit),
      .cmd_patrol_restart (cmd_patrol_restart),
      .cmd_passes_clear   (cmd_passes_clear),
      .scr_pos            (scr_pos),
      .scr_passes         (scr_passes),
      .cfg_ce_threshold   (cfg_ce_threshold),
      .cfg_irq_enable     (cfg_irq_enable),
      .cmd_irq_clear      (cmd_irq_clear),
      .cmd_ce_clear       (cmd_ce_clear),
      .cmd_ue_clear       (cmd_ue_clear),
      .cmd_log_pop        (cmd_log_pop),
      .cmd_overflow_clear (cmd_overflow_clear),
      .log_irq_status     (log_irq_status),
      .log_ce_count       (log_ce_count),
      .log_ue_count       (log_ue_count),
      .log_count          (log_count),
      .log_overflow       (log_overflow),
      .log_head_valid     (log_head_valid),
      .log_head_line      (log_head_line),
      .log_head_device    (log_head_device),
      .log_head_ue        (log_head_ue),
      .log_head_patrol    (log_head_patrol),
      .log_head_x8        (log_head_x8),
      .cfg_admit_enable   (cfg_admit_enable),
      .cfg_yield_ops      (cfg_yield_ops),
      .cfg_limit_req      (cfg_limit_req),
      .cfg_limit_class    (cfg_limit_class),
      .cfg_limit_lines    (cfg_limit_lines),
      .cfg_class          (cfg_class),
      .admit_held_clear   (admit_held_clear),
      .admit_query_src    (admit_query_src),
      .admit_class_count  (admit_class_count),
      .admit_held_count   (admit_held_count),
      .admit_query_count  (admit_query_count),
      .admit_query_class  (admit_query_class)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // ==========================================================================
  // Register model
  // ==========================================================================

  localparam int COUNTERS = 2 * DEVICES;

  logic [31:0] model_mode;
  logic [31:0] model_wb_delay;
  logic [31:0] model_mark[2];
  logic [31:0] model_ctrl;
  logic [31:0] model_interval;
  logic [31:0] model_base[2];
  logic [31:0] model_limit[2];
  logic [31:0] model_irq_enable;
  logic [31:0] model_threshold;
  logic [ 1:0] model_pos_hi;
  logic [31:0] model_retain_ctrl;
  logic [31:0] model_retain_count[4];
  logic [31:0] model_admit_ctrl;
  logic [31:0] model_query;
  logic [31:0] model_limit_word[4];
  logic [31:0] model_class_word[16];

  function automatic void model_reset();
    model_mode       = 32'h0000_0004;
    model_wb_delay   = 32'd64;
    model_mark[0]    = 32'h0;
    model_mark[1]    = 32'h0;
    model_ctrl       = 32'h0;
    model_interval   = 32'd4096;
    model_base       = '{32'h0, 32'h0};
    model_limit      = '{32'h0, 32'h0};
    model_irq_enable = 32'h0;
    model_threshold  = 32'h0000_ffff;
    model_pos_hi     = 2'h0;
    model_retain_ctrl = 32'h0000_0200;
    foreach (model_retain_count[i]) model_retain_count[i] = 32'h0;
    model_admit_ctrl = 32'h0000_4000;
    model_query      = 32'h0;
    foreach (model_limit_word[i]) model_limit_word[i] = 32'h3fff_ffff;
    foreach (model_class_word[i]) model_class_word[i] = 32'h0;
  endfunction

  // Word index of an address in a block of words, or -1
  function automatic int block_slot(logic [11:0] addr, logic [11:0] base, int words);
    if (addr >= base && addr < base + 12'(4 * words) && addr[1:0] == 2'b00) return int'(addr - base) / 4;
    return -1;
  endfunction

  function automatic int ce_slot(logic [11:0] addr);
    if (addr >= REG_CE_COUNT && addr < REG_CE_COUNT + 4 * COUNTERS && addr[1:0] == 2'b00) begin
      return int'(addr - REG_CE_COUNT) / 4;
    end
    return -1;
  endfunction

  logic [11:0] mapped_list[] = '{
      REG_ID, REG_MODE, REG_WB_DELAY, REG_MARK0, REG_MARK1, REG_PATROL_CTRL, REG_PATROL_IVL, REG_PATROL_BASE_LO,
      REG_PATROL_BASE_HI, REG_PATROL_LIM_LO, REG_PATROL_LIM_HI, REG_PATROL_POS_LO, REG_PATROL_POS_HI,
      REG_PATROL_PASSES, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_CE_THRESHOLD, REG_LOG_STATUS, REG_LOG_POP,
      REG_LOG_DATA0, REG_LOG_DATA1, REG_UE_COUNT0, REG_UE_COUNT1, REG_RETAIN_CTRL, REG_RETAIN_LOOKUP0,
      REG_RETAIN_HIT0, REG_RETAIN_LOOKUP1, REG_RETAIN_HIT1
  };

  logic [11:0] admit_list[] = '{
      REG_ADMIT_CTRL, REG_ADMIT_QUERY, REG_ADMIT_LIMIT, REG_ADMIT_LIMIT + 12'h4, REG_ADMIT_LIMIT + 12'h8, REG_ADMIT_LIMIT + 12'hc,
      REG_ADMIT_COUNT, REG_ADMIT_COUNT + 12'h4, REG_ADMIT_COUNT + 12'h8, REG_ADMIT_COUNT + 12'hc,
      REG_ADMIT_HELD, REG_ADMIT_HELD + 12'h4, REG_ADMIT_HELD + 12'h8, REG_ADMIT_HELD + 12'hc,
      REG_ADMIT_CLASS, REG_ADMIT_CLASS + 12'h04, REG_ADMIT_CLASS + 12'h08, REG_ADMIT_CLASS + 12'h0c,
      REG_ADMIT_CLASS + 12'h10, REG_ADMIT_CLASS + 12'h14, REG_ADMIT_CLASS + 12'h18, REG_ADMIT_CLASS + 12'h1c,
      REG_ADMIT_CLASS + 12'h20, REG_ADMIT_CLASS + 12'h24, REG_ADMIT_CLASS + 12'h28, REG_ADMIT_CLASS + 12'h2c,
      REG_ADMIT_CLASS + 12'h30, REG_ADMIT_CLASS + 12'h34, REG_ADMIT_CLASS + 12'h38, REG_ADMIT_CLASS + 12'h3c
  };

  // Words around the admission registers that must stay unmapped
  logic [11:0] admit_neighbours[] = '{
      12'h084, 12'h088, 12'h08c, 12'h098, 12'h09c, 12'h0d0, 12'h0d4, 12'h0fc, 12'h150, 12'h188, 12'h1bc, 12'h200,
      12'h204, 12'h2c0, 12'h3c0, 12'h5c0, 12'h9c0, 12'h890, 12'h4a0
  };

  function automatic bit model_mapped(logic [11:0] addr);
    foreach (mapped_list[i]) if (addr == mapped_list[i]) return 1'b1;
    foreach (admit_list[i]) if (addr == admit_list[i]) return 1'b1;
    return ce_slot(addr) >= 0;
  endfunction

  // Counts and effective classes of the requesters, as the admission unit
  // would show them for the requester of ADMIT_QUERY
  logic [10:0] query_count_of[256];
  logic [ 1:0] query_class_of[256];

  function automatic logic [31:0] model_read(logic [11:0] addr);
    int slot;
    if (ce_slot(addr) >= 0) return {16'h0, log_ce_count[16*ce_slot(addr)+:16]};
    slot = block_slot(addr, REG_ADMIT_LIMIT, 4);
    if (slot >= 0) return model_limit_word[slot];
    slot = block_slot(addr, REG_ADMIT_COUNT, 4);
    if (slot >= 0) return {21'h0, admit_class_count[11*slot+:11]};
    slot = block_slot(addr, REG_ADMIT_HELD, 4);
    if (slot >= 0) return admit_held_count[32*slot+:32];
    slot = block_slot(addr, REG_ADMIT_CLASS, 16);
    if (slot >= 0) return model_class_word[slot];
    case (addr)
      REG_ID:             return 32'h534e_4401;
      REG_MODE:           return model_mode;
      REG_WB_DELAY:       return model_wb_delay;
      REG_MARK0:          return model_mark[0];
      REG_MARK1:          return model_mark[1];
      REG_PATROL_CTRL:    return model_ctrl;
      REG_PATROL_IVL:     return model_interval;
      REG_PATROL_BASE_LO: return model_base[0];
      REG_PATROL_BASE_HI: return model_base[1];
      REG_PATROL_LIM_LO:  return model_limit[0];
      REG_PATROL_LIM_HI:  return model_limit[1];
      REG_PATROL_POS_LO:  return scr_pos[31:0];
      REG_PATROL_POS_HI:  return {30'h0, model_pos_hi};
      REG_PATROL_PASSES:  return scr_passes;
      REG_IRQ_STATUS:     return {30'h0, log_irq_status};
      REG_IRQ_ENABLE:     return model_irq_enable;
      REG_CE_THRESHOLD:   return model_threshold;
      REG_LOG_STATUS:     return {log_overflow, 11'h0, log_count};
      REG_LOG_DATA0:      return log_head_line[31:0];
      REG_LOG_DATA1: begin
        return {
          log_head_valid,
          12'h0,
          log_head_x8,
          log_head_patrol,
          log_head_ue,
          4'h0,
          log_head_device,
          6'h0,
          log_head_line[33:32]
        };
      end
      REG_UE_COUNT0:      return {16'h0, log_ue_count[15:0]};
      REG_UE_COUNT1:      return {16'h0, log_ue_count[31:16]};
      REG_RETAIN_CTRL:    return model_retain_ctrl;
      REG_RETAIN_LOOKUP0: return model_retain_count[0];
      REG_RETAIN_HIT0:    return model_retain_count[1];
      REG_RETAIN_LOOKUP1: return model_retain_count[2];
      REG_RETAIN_HIT1:    return model_retain_count[3];
      REG_ADMIT_CTRL:     return model_admit_ctrl;
      REG_ADMIT_QUERY: begin
        return {5'h0, query_count_of[model_query[7:0]], 6'h0, query_class_of[model_query[7:0]], model_query[7:0]};
      end
      default:            return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb, logic [31:0] fields);
    logic [31:0] bytes;
    for (int i = 0; i < 4; i++) bytes[8*i+:8] = {8{strb[i]}};
    return ((old & ~bytes) | (data & bytes)) & fields;
  endfunction

  function automatic void model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    int slot;
    slot = block_slot(addr, REG_ADMIT_LIMIT, 4);
    if (slot >= 0) model_limit_word[slot] = merge(model_limit_word[slot], data, strb, 32'h3fff_ffff);
    slot = block_slot(addr, REG_ADMIT_CLASS, 16);
    if (slot >= 0) model_class_word[slot] = merge(model_class_word[slot], data, strb, 32'hffff_ffff);
    case (addr)
      REG_MODE:           model_mode = merge(model_mode, data, strb, 32'h0000_000f);
      REG_WB_DELAY:       model_wb_delay = merge(model_wb_delay, data, strb, 32'h0000_ffff);
      REG_MARK0:          model_mark[0] = merge(model_mark[0], data, strb, 32'h0000_010f);
      REG_MARK1:          model_mark[1] = merge(model_mark[1], data, strb, 32'h0000_010f);
      REG_PATROL_CTRL:    model_ctrl = merge(model_ctrl, data, strb, 32'h0000_0001);
      REG_PATROL_IVL:     model_interval = merge(model_interval, data, strb, 32'h00ff_ffff);
      REG_PATROL_BASE_LO: model_base[0] = merge(model_base[0], data, strb, 32'hffff_ffff);
      REG_PATROL_BASE_HI: model_base[1] = merge(model_base[1], data, strb, 32'h0000_0003);
      REG_PATROL_LIM_LO:  model_limit[0] = merge(model_limit[0], data, strb, 32'hffff_ffff);
      REG_PATROL_LIM_HI:  model_limit[1] = merge(model_limit[1], data, strb, 32'h0000_0003);
      REG_IRQ_ENABLE:     model_irq_enable = merge(model_irq_enable, data, strb, 32'h0000_0003);
      REG_CE_THRESHOLD:   model_threshold = merge(model_threshold, data, strb, 32'h0000_ffff);
      REG_RETAIN_CTRL:    model_retain_ctrl = merge(model_retain_ctrl, data, strb, 32'h0000_ff01);
      REG_ADMIT_CTRL:     model_admit_ctrl = merge(model_admit_ctrl, data, strb, 32'h0000_7f01);
      REG_ADMIT_QUERY:    model_query = merge(model_query, data, strb, 32'h0000_00ff);
      default:            ;
    endcase
  endfunction

  // Action pulses of a write in its access phase
  typedef struct packed {
    logic        restart;
    logic        passes_clear;
    logic [1:0]  irq_clear;
    logic [19:0] ce_clear;
    logic [1:0]  ue_clear;
    logic        pop;
    logic        overflow_clear;
    logic [3:0]  held_clear;
  } actions_t;

  actions_t expect_actions = '0;
  int       action_pulses = 0;

  function automatic actions_t model_actions(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    actions_t act = '0;
    bit       any = (strb != 4'h0);
    act.restart = any && (addr == REG_PATROL_BASE_LO || addr == REG_PATROL_BASE_HI || addr == REG_PATROL_LIM_LO ||
                          addr == REG_PATROL_LIM_HI);
    act.passes_clear = any && addr == REG_PATROL_PASSES;
    act.irq_clear = (addr == REG_IRQ_STATUS && strb[0]) ? data[1:0] : 2'b00;
    if (any && ce_slot(addr) >= 0) act.ce_clear[ce_slot(addr)] = 1'b1;
    act.ue_clear[0] = any && addr == REG_UE_COUNT0;
    act.ue_clear[1] = any && addr == REG_UE_COUNT1;
    act.pop = any && addr == REG_LOG_POP;
    act.overflow_clear = any && addr == REG_LOG_STATUS;
    if (any && block_slot(addr, REG_ADMIT_HELD, 4) >= 0) act.held_clear[block_slot(addr, REG_ADMIT_HELD, 4)] = 1'b1;
    return act;
  endfunction

  always @(posedge clk) begin
    actions_t seen;
    seen = '{cmd_patrol_restart, cmd_passes_clear, cmd_irq_clear, cmd_ce_clear, cmd_ue_clear, cmd_log_pop,
             cmd_overflow_clear, admit_held_clear};
    if (rst_n && seen !== expect_actions) fail($sformatf("actions %h, expected %h", seen, expect_actions));
    if (rst_n && seen != '0) action_pulses++;
  end

  task automatic check_outputs();
    bit mark_valid[2];
    for (int s = 0; s < 2; s++) mark_valid[s] = model_mark[s][8] && (model_mark[s][3:0] < DEVICES);
    if (cfg_strict !== model_mode[0] || cfg_ue_error !== model_mode[1] || cfg_demand_scrub !== model_mode[2] ||
        cfg_ecc_x8 !== model_mode[3]) begin
      fail($sformatf("mode outputs %b%b%b%b, model %h", cfg_ecc_x8, cfg_demand_scrub, cfg_ue_error, cfg_strict,
                     model_mode));
    end
    if (cfg_wb_delay !== model_wb_delay[15:0]) fail($sformatf("wb_delay output %0d", cfg_wb_delay));
    if (cfg_mark0_valid !== mark_valid[0] || (mark_valid[0] && cfg_mark0_device !== model_mark[0][3:0])) begin
      fail($sformatf("mark0 output %b/%0d, register %h", cfg_mark0_valid, cfg_mark0_device, model_mark[0]));
    end
    if (cfg_mark1_valid !== mark_valid[1] || (mark_valid[1] && cfg_mark1_device !== model_mark[1][3:0])) begin
      fail($sformatf("mark1 output %b/%0d, register %h", cfg_mark1_valid, cfg_mark1_device, model_mark[1]));
    end
    if (cfg_patrol_enable !== model_ctrl[0] || cfg_patrol_interval !== model_interval[23:0] ||
        cfg_patrol_base !== {model_base[1][1:0], model_base[0]} ||
        cfg_patrol_limit !== {model_limit[1][1:0], model_limit[0]}) begin
      fail($sformatf("patrol outputs %b %0d %h %h", cfg_patrol_enable, cfg_patrol_interval, cfg_patrol_base,
                     cfg_patrol_limit));
    end
    if (cfg_irq_enable !== model_irq_enable[1:0] || cfg_ce_threshold !== model_threshold[15:0]) begin
      fail($sformatf("interrupt outputs %b %h", cfg_irq_enable, cfg_ce_threshold));
    end
    if (cfg_retain_enable !== model_retain_ctrl[0] || cfg_retain_min_ops !== model_retain_ctrl[15:8]) begin
      fail($sformatf("retain outputs %b %0d, register %h", cfg_retain_enable, cfg_retain_min_ops,
                     model_retain_ctrl));
    end
    if (cfg_admit_enable !== model_admit_ctrl[0] || cfg_yield_ops !== model_admit_ctrl[14:8] ||
        admit_query_src !== model_query[7:0]) begin
      fail($sformatf("admission outputs %b %0d %0d, ADMIT_CTRL %h ADMIT_QUERY %h", cfg_admit_enable, cfg_yield_ops,
                     admit_query_src, model_admit_ctrl, model_query));
    end
    for (int c = 0; c < 4; c++) begin
      if (cfg_limit_req[11*c+:11] !== model_limit_word[c][10:0] ||
          cfg_limit_class[11*c+:11] !== model_limit_word[c][21:11] ||
          cfg_limit_lines[8*c+:8] !== model_limit_word[c][29:22]) begin
        fail($sformatf("limits of class %0d: %0d %0d %0d, ADMIT_LIMIT%0d %h", c, cfg_limit_req[11*c+:11],
                       cfg_limit_class[11*c+:11], cfg_limit_lines[8*c+:8], c, model_limit_word[c]));
      end
    end
    for (int r = 0; r < 256; r++) begin
      if (cfg_class[2*r+:2] !== model_class_word[r/16][2*(r%16)+:2]) begin
        fail($sformatf("class of requester %0d is %0d, ADMIT_CLASS%0d %h", r, cfg_class[2*r+:2], r / 16,
                       model_class_word[r/16]));
        break;
      end
    end
  endtask

  // ==========================================================================
  // Admission state
  // ==========================================================================

  assign admit_query_count = query_count_of[admit_query_src];
  assign admit_query_class = query_class_of[admit_query_src];

  // Cycles held, counted and cleared as in the admission unit: a random step
  // per class and cycle, saturating, and cleared by the clear pulse
  logic [3:0] held_step;

  always @(negedge clk) held_step <= 4'($urandom);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_held_count <= '0;
    end else begin
      for (int c = 0; c < 4; c++) begin
        if (admit_held_clear[c]) begin
          admit_held_count[32*c+:32] <= 32'h0;
          held_clears++;
        end else if (held_step[c] && admit_held_count[32*c+:32] != 32'hffff_ffff) begin
          admit_held_count[32*c+:32] <= admit_held_count[32*c+:32] + 32'h1;
        end
        if (admit_held_count[32*c+:32] == 32'hffff_ffff) held_saturated++;
      end
    end
  end

  // Moves the cycle counts close to saturation
  task automatic held_near_full();
    @(negedge clk);
    for (int c = 0; c < 4; c++) admit_held_count[32*c+:32] = 32'hffff_fff8 - 32'(c);
  endtask

  task automatic shuffle_admit();
    for (int i = 0; i < 8; i++) begin
      int r = $urandom % 256;
      query_count_of[r] = 11'($urandom);
      query_class_of[r] = 2'($urandom);
    end
    query_count_of[admit_query_src] = 11'($urandom);
    query_class_of[admit_query_src] = 2'($urandom);
    admit_class_count = {4{11'($urandom)}} ^ {11'($urandom), 11'($urandom), 11'($urandom), 11'($urandom)};
  endtask

  // ==========================================================================
  // Retained line cache counters
  // ==========================================================================

  // Lookup and hit pulses of both pipelines, changed at falling edges. A hit
  // comes only with a lookup, as in the pipeline. Each counter counts the
  // pulses of every cycle out of reset and stops at all ones.
  int retain_pulses = 0;
  bit retain_saturated = 1'b0;

  always @(negedge clk) begin
    logic [1:0] lookup;
    lookup     = 2'($urandom);
    ret_lookup <= lookup;
    ret_hit    <= lookup & 2'($urandom);
  end

  always @(posedge clk) begin
    logic [3:0] pulse;
    pulse = {ret_hit[1], ret_lookup[1], ret_hit[0], ret_lookup[0]};
    if (rst_n) begin
      for (int i = 0; i < 4; i++) begin
        if (pulse[i] && model_retain_count[i] != 32'hffff_ffff) model_retain_count[i] += 1;
        if (pulse[i]) retain_pulses++;
        if (model_retain_count[i] == 32'hffff_ffff) retain_saturated = 1'b1;
      end
    end
  end

  // Moves every counter to a few pulses below saturation. The counters are
  // written through the hierarchy at a falling edge, because no register
  // access can reach 2^32 pulses in a simulation of this length.
  task automatic retain_near_full();
    @(negedge clk);
    for (int i = 0; i < 4; i++) model_retain_count[i] = 32'hffff_fff0 - 32'(i);
    u_dut.regs_retain_count_q = {
      model_retain_count[3], model_retain_count[2], model_retain_count[1], model_retain_count[0]
    };
  endtask

  // ==========================================================================
  // Scrubber and error log state
  // ==========================================================================

  // Random values on the state inputs, changed at falling edges so that a
  // read must return the value of its setup phase
  bit hold_pos = 1'b0;

  task automatic shuffle_state();
    if (!hold_pos) scr_pos = {2'($urandom), 32'($urandom)};
    scr_passes = $urandom;
    log_irq_status = 2'($urandom);
    for (int i = 0; i < 10; i++) log_ce_count[32*i+:32] = $urandom;
    log_ue_count    = $urandom;
    log_count       = 5'($urandom % 17);
    log_overflow    = 16'($urandom);
    log_head_valid  = 1'($urandom);
    log_head_line   = {2'($urandom), 32'($urandom)};
    log_head_device = 4'($urandom);
    log_head_ue     = 1'($urandom);
    log_head_patrol = 1'($urandom);
    log_head_x8     = 1'($urandom);
    shuffle_admit();
  endtask

  // ==========================================================================
  // APB requester
  // ==========================================================================

  initial begin
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = '0;
    apb_pwdata  = '0;
    apb_pstrb   = '0;
    model_reset();
    for (int r = 0; r < 256; r++) begin
      query_count_of[r] = 11'($urandom);
      query_class_of[r] = 2'($urandom);
    end
    shuffle_state();
  end

  // One transfer, called on a falling edge, which drives its setup phase. It
  // returns on the falling edge after the access phase, with the bus left
  // selected when the next transfer follows at once, else after an idle cycle.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                          input bit keep_selected);
    logic [31:0] expect_data;
    bit          expect_error;
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = write ? data : $urandom;
    apb_pstrb   = write ? strb : 4'h0;
    if ($urandom % 2) shuffle_state();
    expect_error = !model_mapped(addr);
    expect_data  = (write || expect_error) ? 32'h0 : model_read(addr);
    if (!write && addr == REG_PATROL_POS_LO) model_pos_hi = scr_pos[33:32];
    if (!write && addr == REG_LOG_DATA1 && expect_data[LOG_DATA1_X8]) x8_record_reads++;
    if (!write && addr == REG_ADMIT_QUERY) query_reads++;
    @(negedge clk);
    apb_penable = 1'b1;
    if (write && !expect_error) expect_actions = model_actions(addr, data, strb);
    shuffle_state();
    @(posedge clk);
    transfers++;
    if (apb_pready !== 1'b1) fail("PREADY low in an access phase");
    if (apb_pslverr !== expect_error) begin
      fail($sformatf("%s 0x%03h: PSLVERR %b", write ? "write" : "read", addr, apb_pslverr));
    end
    if (!write && apb_prdata !== expect_data) begin
      fail($sformatf("read 0x%03h: %h, expected %h", addr, apb_prdata, expect_data));
    end
    if (apb_pslverr === 1'b1) error_responses++;
    if (write && addr == REG_MODE && strb[0] && data[MODE_ECC_X8] != model_mode[MODE_ECC_X8]) x8_mode_changes++;
    if (write && !expect_error) model_write(addr, data, strb);
    @(negedge clk);
    expect_actions = '0;
    apb_penable    = 1'b0;
    check_outputs();
    if (!keep_selected) begin
      apb_psel = 1'b0;
      @(negedge clk);
    end
  endtask

  task automatic read_check(input logic [11:0] addr);
    transfer(1'b0, addr, 32'h0, 4'h0, 1'b0);
  endtask

  task automatic write_full(input logic [11:0] addr, input logic [31:0] data);
    transfer(1'b1, addr, data, 4'hf, 1'b0);
  endtask

  function automatic logic [11:0] random_address();
    case ($urandom % 5)
      0, 1:    return mapped_list[$urandom%mapped_list.size()];
      2:       return REG_CE_COUNT + 12'(4 * ($urandom % 24));
      3:       return 12'($urandom) & 12'hffc;
      default: return 12'($urandom);
    endcase
  endfunction

  // Admission registers and the addresses around them
  function automatic logic [11:0] random_admit_address();
    case ($urandom % 4)
      0, 1:    return admit_list[$urandom%admit_list.size()];
      2:       return (REG_ADMIT_CTRL - 12'h8) + 12'($urandom % 72);
      default: return (REG_ADMIT_CLASS - 12'h8) + 12'($urandom % 80);
    endcase
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    logic [11:0] addr;

    // An access whose setup phase is the first cycle after reset
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    if (apb_pready !== 1'b0) fail("PREADY high in reset");
    #2 rst_n = 1'b1;
    apb_psel   = 1'b1;
    apb_pwrite = 1'b0;
    apb_paddr  = REG_ID;
    @(posedge clk);
    if (apb_pready !== 1'b0) fail("PREADY high in the first cycle after reset");
    @(negedge clk);
    apb_penable = 1'b1;
    @(posedge clk);
    if (apb_pready !== 1'b1 || apb_prdata !== 32'h534e_4401 || apb_pslverr !== 1'b0) begin
      fail($sformatf("first read after reset: ready %b data %h error %b", apb_pready, apb_prdata, apb_pslverr));
    end
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    check_outputs();
    @(negedge clk);

    // Reset values
    foreach (mapped_list[i]) read_check(mapped_list[i]);
    foreach (admit_list[i]) read_check(admit_list[i]);

    // Position read while the walk crosses 2^32 lines, both ways. The upper
    // half must come from the read of the lower half.
    hold_pos = 1'b1;
    for (int up = 0; up < 2; up++) begin
      scr_pos = up ? 34'h0_ffff_ffff : 34'h1_0000_0000;
      read_check(REG_PATROL_POS_LO);
      scr_pos = up ? 34'h1_0000_0000 : 34'h0_ffff_ffff;
      read_check(REG_PATROL_POS_HI);
      if (model_pos_hi !== (up ? 2'h0 : 2'h1)) fail("position halves taken from two positions");
      read_check(REG_PATROL_POS_LO);
      read_check(REG_PATROL_POS_HI);
    end
    hold_pos = 1'b0;

    // Every word address of the port, read and written
    for (int a = 0; a < 4096; a += 4) read_check(12'(a));
    for (int a = 0; a < 4096; a += 4) begin
      if (!model_mapped(12'(a))) transfer(1'b1, 12'(a), $urandom, 4'hf, 1'b0);
    end
    for (int a = 1; a < 4; a++) begin
      read_check(REG_MODE + 12'(a));
      transfer(1'b1, REG_MODE + 12'(a), 32'hffff_ffff, 4'hf, 1'b0);
    end

    // Read-only identification
    write_full(REG_ID, 32'h0);
    read_check(REG_ID);

    // Byte strobes one at a time, on every writable register
    for (int b = 0; b < 4; b++) begin
      transfer(1'b1, REG_WB_DELAY, 32'h0, 4'h1 << b, 1'b0);
      read_check(REG_WB_DELAY);
      transfer(1'b1, REG_MARK0, 32'hffff_ffff, 4'h1 << b, 1'b0);
      read_check(REG_MARK0);
      foreach (mapped_list[i]) begin
        transfer(1'b1, mapped_list[i], 32'hffff_ffff, 4'h1 << b, 1'b0);
        read_check(mapped_list[i]);
        transfer(1'b1, mapped_list[i], 32'h0, 4'h1 << b, 1'b0);
        read_check(mapped_list[i]);
      end
      foreach (admit_list[i]) begin
        transfer(1'b1, admit_list[i], 32'hffff_ffff, 4'h1 << b, 1'b0);
        read_check(admit_list[i]);
        transfer(1'b1, admit_list[i], 32'h0, 4'h1 << b, 1'b0);
        read_check(admit_list[i]);
      end
    end

    // Every counter cleared, and writes with no strobe, which act on nothing
    for (int c = 0; c < COUNTERS; c++) begin
      write_full(REG_CE_COUNT + 12'(4 * c), $urandom);
      transfer(1'b1, REG_CE_COUNT + 12'(4 * c), $urandom, 4'h0, 1'b0);
    end
    foreach (mapped_list[i]) transfer(1'b1, mapped_list[i], $urandom, 4'h0, 1'b0);
    foreach (admit_list[i]) transfer(1'b1, admit_list[i], $urandom, 4'h0, 1'b0);

    // Every MODE value, then ECC_X8 against writes on the other byte lanes
    for (int m = 0; m < 16; m++) begin
      write_full(REG_MODE, 32'(m));
      read_check(REG_MODE);
    end
    for (int b = 1; b < 4; b++) begin
      transfer(1'b1, REG_MODE, 32'h0, 4'h1 << b, 1'b0);
      read_check(REG_MODE);
    end
    write_full(REG_MODE, 32'h0000_0004);

    // Marks on every device number, with and without valid
    for (int d = 0; d < 16; d++) begin
      write_full(REG_MARK0, 32'h100 | d);
      write_full(REG_MARK1, 32'h100 | (15 - d));
      read_check(REG_MARK0);
      write_full(REG_MARK0, d);
    end

    // Counters that saturate, read while they approach and hold all ones
    retain_near_full();
    for (int n = 0; n < 40; n++) begin
      read_check(REG_RETAIN_LOOKUP0 + 12'(4 * (n % 4)));
      write_full(REG_RETAIN_LOOKUP0 + 12'(4 * (n % 4)), 32'h0);
    end

    // Admission registers: every byte lane of each word on its own, with a
    // value that differs per lane
    for (int b = 0; b < 4; b++) begin
      foreach (admit_list[i]) begin
        transfer(1'b1, admit_list[i], 32'h5a3c_96e1 ^ {4{8'(i)}}, 4'h1 << b, 1'b0);
        read_check(admit_list[i]);
      end
    end

    // Byte addresses inside the admission registers, and the unmapped words
    // around them, none of which may change a register
    foreach (admit_list[i]) begin
      for (int a = 1; a < 4; a++) begin
        transfer(1'b1, admit_list[i] + 12'(a), 32'hffff_ffff, 4'hf, 1'b0);
        read_check(admit_list[i] + 12'(a));
      end
    end
    foreach (admit_neighbours[i]) begin
      transfer(1'b1, admit_neighbours[i], 32'h0, 4'hf, 1'b0);
      read_check(admit_neighbours[i]);
    end
    foreach (admit_list[i]) read_check(admit_list[i]);

    // YIELD_OPS reads back 0 as written, and every value of it
    for (int y = 0; y < 128; y += 9) begin
      transfer(1'b1, REG_ADMIT_CTRL, 32'(y) << 8 | 32'(y % 2), 4'h3, 1'b0);
      read_check(REG_ADMIT_CTRL);
    end
    transfer(1'b1, REG_ADMIT_CTRL, 32'h0, 4'h2, 1'b0);
    read_check(REG_ADMIT_CTRL);
    write_full(REG_ADMIT_CTRL, 32'h0000_4000);

    // ADMIT_QUERY written and read back to back, for every requester, with
    // the read in the cycle after the write
    for (int r = 0; r < 256; r++) begin
      transfer(1'b1, REG_ADMIT_QUERY, 32'hffff_ff00 | r, 4'($urandom) | 4'h1, 1'b1);
      read_check(REG_ADMIT_QUERY);
    end
    transfer(1'b1, REG_ADMIT_QUERY, 32'h0000_0011, 4'he, 1'b0);
    read_check(REG_ADMIT_QUERY);

    // Each class of each requester on its own
    for (int r = 0; r < 256; r += 7) begin
      write_full(REG_ADMIT_CLASS + 12'(4 * (r / 16)), 32'(r % 4) << (2 * (r % 16)));
      read_check(REG_ADMIT_CLASS + 12'(4 * (r / 16)));
    end
    for (int n = 0; n < 16; n++) write_full(REG_ADMIT_CLASS + 12'(4 * n), 32'h0);

    // Every limit field at 0, and back to its largest value
    for (int c = 0; c < 4; c++) begin
      write_full(REG_ADMIT_LIMIT + 12'(4 * c), 32'h0);
      read_check(REG_ADMIT_LIMIT + 12'(4 * c));
      write_full(REG_ADMIT_LIMIT + 12'(4 * c), 32'hffff_ffff);
      read_check(REG_ADMIT_LIMIT + 12'(4 * c));
    end

    // Cycle counts cleared by a write on any one byte lane, none by a write
    // without strobes, and held at all ones
    for (int n = 0; n < 16; n++) begin
      read_check(REG_ADMIT_HELD + 12'(4 * (n % 4)));
      transfer(1'b1, REG_ADMIT_HELD + 12'(4 * (n % 4)), $urandom, 4'h1 << (n / 4), 1'b1);
      read_check(REG_ADMIT_HELD + 12'(4 * (n % 4)));
      transfer(1'b1, REG_ADMIT_HELD + 12'(4 * (n % 4)), $urandom, 4'h0, 1'b0);
    end
    held_near_full();
    for (int n = 0; n < 40; n++) read_check(REG_ADMIT_HELD + 12'(4 * (n % 4)));
    for (int c = 0; c < 4; c++) write_full(REG_ADMIT_HELD + 12'(4 * c), 32'h0);

    // Random transfers among the admission registers and their neighbours
    for (int n = 0; n < 2000; n++) begin
      addr = random_admit_address();
      transfer($urandom % 2, addr, $urandom, 4'($urandom), ($urandom % 3) != 0);
      if (!apb_psel && $urandom % 4 == 0) repeat ($urandom % 3) @(negedge clk);
    end
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    @(negedge clk);

    // Random transfers, back to back and with idle gaps, and resets in between
    for (int round = 0; round < 4; round++) begin
      for (int n = 0; n < 1500; n++) begin
        addr = random_address();
        transfer($urandom % 2, addr, $urandom, 4'($urandom), ($urandom % 3) != 0);
        if (!apb_psel && $urandom % 4 == 0) repeat ($urandom % 3) @(negedge clk);
      end
      apb_psel    = 1'b0;
      apb_penable = 1'b0;
      rst_n       = 1'b0;
      model_reset();
      @(negedge clk);
      if (apb_pready !== 1'b0) fail("PREADY high in reset");
      check_outputs();
      rst_n = 1'b1;
      @(negedge clk);
    end

    if (!retain_saturated) fail("no retain counter reached saturation");
    if (held_saturated == 0) fail("no cycle count of a class reached saturation");
    if (errors == 0 && error_responses > 1000 && action_pulses > 500 && x8_record_reads > 10 &&
        x8_mode_changes > 4 && query_reads > 256 && held_clears > 50) begin
      $display(
          "TEST PASSED: %0d transfers, %0d error responses, %0d action pulses, %0d counter pulses, %0d x8 record reads, %0d ECC_X8 changes, %0d query reads, %0d held clears",
          transfers, error_responses, action_pulses, retain_pulses, x8_record_reads, x8_mode_changes, query_reads,
          held_clears);
    end else begin
      $display(
          "TEST FAILED: %0d errors in %0d transfers, %0d x8 record reads, %0d ECC_X8 changes, %0d query reads, %0d held clears",
          errors, transfers, x8_record_reads, x8_mode_changes, query_reads, held_clears);
    end
    $finish;
  end

endmodule
