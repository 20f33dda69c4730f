// ============================================================================
// tb_mgmt.svh : register, error log and patrol model and monitor
// ============================================================================

localparam bit [11:0] REG_PATROL_IVL = 12'h014;
localparam bit [11:0] REG_PATROL_BASE_LO = 12'h018;
localparam bit [11:0] REG_PATROL_BASE_HI = 12'h01c;
localparam bit [11:0] REG_PATROL_LIM_LO = 12'h020;
localparam bit [11:0] REG_PATROL_LIM_HI = 12'h024;
localparam bit [11:0] REG_PATROL_POS_LO = 12'h028;
localparam bit [11:0] REG_PATROL_POS_HI = 12'h02c;
localparam bit [11:0] REG_PATROL_PASSES = 12'h030;
localparam bit [11:0] REG_IRQ_STATUS = 12'h050;
localparam bit [11:0] REG_IRQ_ENABLE = 12'h054;
localparam bit [11:0] REG_CE_THRESHOLD = 12'h058;
localparam bit [11:0] REG_LOG_STATUS = 12'h060;
localparam bit [11:0] REG_LOG_POP = 12'h064;
localparam bit [11:0] REG_LOG_DATA0 = 12'h068;
localparam bit [11:0] REG_LOG_DATA1 = 12'h06c;
localparam bit [11:0] REG_CE_COUNT = 12'h100;
localparam bit [11:0] REG_UE_COUNT0 = 12'h180;
localparam bit [11:0] REG_UE_COUNT1 = 12'h184;
localparam int LOG_DEPTH = 16;

typedef struct {
  bit [33:0] line;
  int        device;
  bit        ue;
  bit        patrol;
  bit        x8;
} log_rec_t;

// ----------------------------------------------------------------------------
// Register contents
// ----------------------------------------------------------------------------

bit [31:0] rm_mode;
bit [31:0] rm_wb_delay;
bit [31:0] rm_mark[2];
bit        rm_enable;
bit [23:0] rm_ivl;
bit [33:0] rm_base;
bit [33:0] rm_limit;
bit [33:0] rm_pos;
bit [1:0]  rm_pos_hi;
bit [31:0] rm_passes;
bit [1:0]  rm_irq_status;
bit [1:0]  rm_irq_enable;
bit [15:0] rm_threshold;
bit [15:0] rm_ce[2][10];
bit [15:0] rm_ue[2];
log_rec_t  rm_log[$];
bit [15:0] rm_overflow;

// Monitor state
bit        mon_read_pending = 0;
bit [11:0] mon_read_addr;
bit [31:0] mon_read_value;
bit        mon_read_mapped;
int        mon_reads_checked = 0;
int        mon_irq_cycles = 0;
int        n_log_events = 0;
int        n_both_events = 0;
int        n_lost_records = 0;
int        n_write_with_event = 0;
int        n_other_mode_events = 0;
longint    last_event_cycle = -1;

// Walk state
bit        walk_pres[2] = '{0, 0};
bit        walk_en_prev = 0;
longint    walk_start = -1;
bit        walk_raise_pred = 0;
bit [33:0] walk_prev_pos;
bit [33:0] walk_prev_limit;
bit [33:0] walk_prev_base;
longint    walk_restart_at = -1;
bit [33:0] walk_pos_before_restart;
int        n_scrub_presented = 0;
int        n_scrub_taken = 0;
bit        walk_check_timing = 1;
bit        walk_check_idle_accept = 0;
longint    scrub_taken_at[bit [33:0]];
int        scrub_accepted[bit [33:0]];
bit [33:0] scrub_last_line = '0;
longint    scrub_last_at = -1;

wire        scrub_valid_w[2];
wire        scrub_ready_w[2];
wire [32:0] scrub_line_w [2];
assign scrub_valid_w[0] = dut.u_pipe0.scrub_valid;
assign scrub_ready_w[0] = dut.u_pipe0.scrub_ready;
assign scrub_line_w[0]  = dut.u_pipe0.scrub_line;
assign scrub_valid_w[1] = dut.u_pipe1.scrub_valid;
assign scrub_ready_w[1] = dut.u_pipe1.scrub_ready;
assign scrub_line_w[1]  = dut.u_pipe1.scrub_line;

function automatic void mgmt_reset();
  rm_mode       = 32'h4;
  rm_wb_delay   = 32'h40;
  rm_mark       = '{0, 0};
  rm_enable     = 0;
  rm_ivl        = 24'd4096;
  rm_base       = 0;
  rm_limit      = 0;
  rm_pos        = 0;
  rm_pos_hi     = 0;
  rm_passes     = 0;
  rm_irq_status = 0;
  rm_irq_enable = 0;
  rm_threshold  = 16'hffff;
  foreach (rm_ce[s, d]) rm_ce[s][d] = 0;
  rm_ue            = '{0, 0};
  rm_log.delete();
  rm_overflow      = 0;
  mon_read_pending = 0;
  walk_pres        = '{0, 0};
  walk_en_prev     = 0;
  walk_start       = -1;
  walk_raise_pred  = 0;
  walk_restart_at  = -1;
  walk_prev_pos    = 0;
  walk_prev_limit  = 0;
  walk_prev_base   = 0;
  retain_reset();
  admit_reset();
endfunction

function automatic bit [15:0] sat16(bit [15:0] v);
  return (v == 16'hffff) ? v : v + 16'd1;
endfunction

// Contents of a mapped register, or 0 with mapped = 0
function automatic bit [31:0] rm_read(bit [11:0] addr, output bit mapped);
  mapped = 1;
  if (addr >= REG_CE_COUNT && addr < REG_CE_COUNT + 12'd80 && addr[1:0] == 0) begin
    int i = int'(addr - REG_CE_COUNT) / 4;
    return 32'(rm_ce[i/10][i%10]);
  end
  case (addr)
    REG_ID:             return ID_VALUE;
    REG_MODE:           return rm_mode;
    REG_WB_DELAY:       return rm_wb_delay;
    REG_PATROL_CTRL:    return 32'(rm_enable);
    REG_PATROL_IVL:     return 32'(rm_ivl);
    REG_PATROL_BASE_LO: return rm_base[31:0];
    REG_PATROL_BASE_HI: return 32'(rm_base[33:32]);
    REG_PATROL_LIM_LO:  return rm_limit[31:0];
    REG_PATROL_LIM_HI:  return 32'(rm_limit[33:32]);
    REG_PATROL_POS_LO:  return rm_pos[31:0];
    REG_PATROL_POS_HI:  return 32'(rm_pos_hi);
    REG_PATROL_PASSES:  return rm_passes;
    REG_MARK0:          return rm_mark[0];
    REG_MARK1:          return rm_mark[1];
    REG_IRQ_STATUS:     return 32'(rm_irq_status);
    REG_IRQ_ENABLE:     return 32'(rm_irq_enable);
    REG_CE_THRESHOLD:   return 32'(rm_threshold);
    REG_LOG_STATUS:     return {rm_overflow, 11'd0, 5'(rm_log.size())};
    REG_LOG_POP:        return 32'd0;
    REG_LOG_DATA0:      return (rm_log.size() > 0) ? rm_log[0].line[31:0] : 32'd0;
    REG_LOG_DATA1: begin
      if (rm_log.size() == 0) return 32'd0;
      return {1'b1, 12'd0, rm_log[0].x8, rm_log[0].patrol, rm_log[0].ue, 4'd0,
              4'(rm_log[0].device), 6'd0, rm_log[0].line[33:32]};
    end
    REG_UE_COUNT0:      return 32'(rm_ue[0]);
    REG_UE_COUNT1:      return 32'(rm_ue[1]);
    default:            return admit_mapped(addr) ? admit_rm_read(addr, mapped) : retain_rm_read(addr, mapped);
  endcase
endfunction

function automatic bit rm_mapped(bit [11:0] addr);
  bit mapped;
  void'(rm_read(addr, mapped));
  return mapped;
endfunction

function automatic bit [31:0] merge_bytes(bit [31:0] old, bit [31:0] data, bit [3:0] strb,
                                          bit [31:0] field);
  bit [31:0] m = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}} & field;
  return (old & ~m) | (data & m);
endfunction

// Action and storage of a write in its access cycle
function automatic void rm_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
  bit any = (strb != 0);
  if (addr >= REG_CE_COUNT && addr < REG_CE_COUNT + 12'd80 && addr[1:0] == 0) begin
    int i = int'(addr - REG_CE_COUNT) / 4;
    if (any) rm_ce[i/10][i%10] = 0;
    return;
  end
  case (addr)
    REG_MODE: begin
      rm_mode = merge_bytes(rm_mode, data, strb, 32'hf);
      if (rm_mode[3] != ecc_x8) begin
        ecc_x8_alt        = ecc_x8;
        ecc_x8            = rm_mode[3];
        ecc_x8_changed_at = cycle;
        note($sformatf("MODE.ECC_X8 written to %0d", ecc_x8));
      end
    end
    REG_WB_DELAY:       rm_wb_delay = merge_bytes(rm_wb_delay, data, strb, 32'hffff);
    REG_PATROL_CTRL:    rm_enable = merge_bytes(32'(rm_enable), data, strb, 32'h1);
    REG_PATROL_IVL:     rm_ivl = 24'(merge_bytes(32'(rm_ivl), data, strb, 32'hff_ffff));
    REG_PATROL_BASE_LO, REG_PATROL_BASE_HI, REG_PATROL_LIM_LO, REG_PATROL_LIM_HI: begin
      case (addr)
        REG_PATROL_BASE_LO: rm_base[31:0] = merge_bytes(rm_base[31:0], data, strb, '1);
        REG_PATROL_BASE_HI: rm_base[33:32] = 2'(merge_bytes(32'(rm_base[33:32]), data, strb, 32'h3));
        REG_PATROL_LIM_LO:  rm_limit[31:0] = merge_bytes(rm_limit[31:0], data, strb, '1);
        default:            rm_limit[33:32] = 2'(merge_bytes(32'(rm_limit[33:32]), data, strb, 32'h3));
      endcase
      if (any) begin
        if (walk_restart_at != cycle) walk_pos_before_restart = rm_pos;
        walk_restart_at = cycle;
        rm_pos = rm_base;
      end
    end
    REG_PATROL_PASSES:  if (any) rm_passes = 0;
    REG_MARK0:          rm_mark[0] = merge_bytes(rm_mark[0], data, strb, 32'h10f);
    REG_MARK1:          rm_mark[1] = merge_bytes(rm_mark[1], data, strb, 32'h10f);
    REG_IRQ_STATUS:     if (strb[0]) rm_irq_status &= ~data[1:0];
    REG_IRQ_ENABLE:     rm_irq_enable = 2'(merge_bytes(32'(rm_irq_enable), data, strb, 32'h3));
    REG_CE_THRESHOLD:   rm_threshold = 16'(merge_bytes(32'(rm_threshold), data, strb, 32'hffff));
    REG_LOG_STATUS:     if (any) rm_overflow = 0;
    REG_LOG_POP:        if (any && rm_log.size() > 0) void'(rm_log.pop_front());
    REG_UE_COUNT0:      if (any) rm_ue[0] = 0;
    REG_UE_COUNT1:      if (any) rm_ue[1] = 0;
    default: begin
      if (admit_mapped(addr)) admit_rm_write(addr, data, strb);
      else retain_rm_write(addr, data, strb);
    end
  endcase
endfunction

// Events of one cycle, subchannel 0 first, with the threshold and ECC mode
// held in it. A corrected event of the other mode is logged, not counted.
function automatic void rm_events(bit [15:0] threshold, bit mode_x8);
  for (int s = 0; s < 2; s++) begin
    log_rec_t r;
    if (err_valid[s] !== 1'b1) continue;
    n_log_events++;
    r.line   = {err_line[s], s[0]};
    r.ue     = (err_status[s] == 2'(DEC_UE));
    r.device = r.ue ? 0 : int'(err_device[s]);
    r.patrol = err_patrol[s];
    r.x8     = err_x8[s];
    if (r.ue) begin
      rm_ue[s] = sat16(rm_ue[s]);
      rm_irq_status[1] = 1;
    end else if (r.x8 != mode_x8) begin
      n_other_mode_events++;
    end else if (r.device <= (r.x8 ? 4 : 9)) begin
      rm_ce[s][r.device] = sat16(rm_ce[s][r.device]);
      if (rm_ce[s][r.device] >= threshold) rm_irq_status[0] = 1;
    end
    if (rm_log.size() < LOG_DEPTH) begin
      rm_log.push_back(r);
    end else begin
      rm_overflow = sat16(rm_overflow);
      n_lost_records++;
    end
  end
  if (err_valid[0] === 1'b1 && err_valid[1] === 1'b1) n_both_events++;
  if (err_valid[0] === 1'b1 || err_valid[1] === 1'b1) last_event_cycle = cycle;
endfunction

// ----------------------------------------------------------------------------
// Patrol walk
// ----------------------------------------------------------------------------

function automatic void walk_sample();
  bit        new_pres = 0;
  bit [33:0] line;
  bit        waiting;
  int        cnt = 0;
  for (int p = 0; p < 2; p++) begin
    if (scrub_valid_w[p] === 1'b1) begin
      cnt++;
      if (!walk_pres[p]) begin
        new_pres = 1;
        line     = {scrub_line_w[p], p[0]};
      end
    end else if (scrub_valid_w[p] !== 1'b0) begin
      fail($sformatf("pipe %0d scrub_valid is %b", p, scrub_valid_w[p]));
    end
  end
  if (cnt > 1) fail("scrub requests presented to both pipelines at once");

  // A request first presented now was raised in the cycle before
  if (new_pres) begin
    bit [33:0] want = (walk_restart_at == cycle - 1) ? walk_pos_before_restart : walk_prev_pos;
    n_scrub_presented++;
    if (line != want)
      fail($sformatf("scrub request for line index %h, the walk is at %h", line, want));
    if (walk_check_timing && !walk_raise_pred)
      fail($sformatf("scrub request for %h presented in cycle %0d, no request was due", line, cycle));
    if (line >= walk_prev_limit && rm_passes != 32'hffff_ffff) rm_passes++;
    if (walk_restart_at != cycle - 1) rm_pos = (line >= walk_prev_limit) ? walk_prev_base : line + 1;
  end else if (walk_check_timing && walk_raise_pred) begin
    fail($sformatf("scrub request due in cycle %0d was not presented", cycle));
  end

  // Interval start and the raise of this cycle
  if (new_pres || (rm_enable && !walk_en_prev)) walk_start = cycle;
  waiting = 0;
  for (int p = 0; p < 2; p++) begin
    if (scrub_valid_w[p] === 1'b1) begin
      if (scrub_ready_w[p] === 1'b1) begin
        bit [33:0] l = {scrub_line_w[p], p[0]};
        n_scrub_taken++;
        scrub_taken_at[l] = cycle;
        walk_pres[p] = 0;
      end else begin
        waiting      = 1;
        walk_pres[p] = 1;
      end
    end else begin
      walk_pres[p] = 0;
    end
  end
  walk_raise_pred = rm_enable && walk_start >= 0 &&
      cycle + 1 - walk_start >= ((rm_ivl == 0) ? 1 : longint'(rm_ivl)) && !waiting;
  walk_en_prev    = rm_enable;
  walk_prev_pos   = rm_pos;
  walk_prev_limit = rm_limit;
  walk_prev_base  = rm_base;
endfunction

// A scrub taken in cycle t of an idle engine is accepted in cycle t + 1
function automatic void walk_accepted(bit [33:0] line);
  if (scrub_accepted.exists(line)) scrub_accepted[line]++;
  else scrub_accepted[line] = 1;
  scrub_last_line = line;
  scrub_last_at   = cycle;
  if (!walk_check_idle_accept) return;
  if (!scrub_taken_at.exists(line))
    fail($sformatf("scrub of line index %h accepted but never taken from the walk", line));
  else if (scrub_taken_at[line] + 1 != cycle)
    fail($sformatf("scrub of line index %h taken in cycle %0d, accepted in %0d", line,
                   scrub_taken_at[line], cycle));
endfunction

// ----------------------------------------------------------------------------
// One cycle
// ----------------------------------------------------------------------------

function automatic void mgmt_sample();
  bit [15:0] threshold;
  bit        mode_x8;
  bit        mapped;

  // irq is the enabled status of this cycle
  mon_irq_cycles++;
  if (irq !== ((rm_irq_status & rm_irq_enable) != 0))
    fail($sformatf("irq is %b, IRQ_STATUS %b and IRQ_ENABLE %b", irq, rm_irq_status,
                   rm_irq_enable));

  walk_sample();

  // A read shows the contents of its setup cycle
  if (apb_psel && !apb_penable) begin
    mon_read_pending = !apb_pwrite;
    mon_read_addr    = apb_paddr;
    mon_read_value   = rm_read(apb_paddr, mon_read_mapped);

    // A read of the low half takes the high half of the same position
    if (!apb_pwrite && apb_paddr == REG_PATROL_POS_LO) rm_pos_hi = rm_pos[33:32];
  end

  // Access phase: check, then the write's action ahead of the cycle's events
  threshold = rm_threshold;
  mode_x8   = rm_mode[3];
  if (apb_psel && apb_penable && apb_pready) begin
    mapped = rm_mapped(apb_paddr);
    if (apb_pslverr !== !mapped)
      fail($sformatf("APB %s of %h: PSLVERR %b", apb_pwrite ? "write" : "read", apb_paddr,
                     apb_pslverr));
    if (!apb_pwrite && mon_read_pending) begin
      mon_reads_checked++;
      if (apb_prdata !== mon_read_value)
        fail($sformatf("APB read of %h gives %h, expected %h", mon_read_addr, apb_prdata,
                       mon_read_value));
    end
    if (apb_pwrite && mapped) begin
      rm_write(apb_paddr, apb_pwdata, apb_pstrb);
      if (err_valid[0] === 1'b1 || err_valid[1] === 1'b1) n_write_with_event++;
    end
    mon_read_pending = 0;
  end

  rm_events(threshold, mode_x8);
  retain_rm_events();
endfunction

// Register contents as the model holds them now
function automatic bit [31:0] reg_now(bit [11:0] addr);
  bit mapped;
  return rm_read(addr, mapped);
endfunction
