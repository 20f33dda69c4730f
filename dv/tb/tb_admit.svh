// ============================================================================
// tb_admit.svh : admission limit registers, counts and checks
// ============================================================================

localparam bit [11:0] REG_ADMIT_CTRL = 12'h090;
localparam bit [11:0] REG_ADMIT_QUERY = 12'h094;
localparam bit [11:0] REG_ADMIT_LIMIT = 12'h0a0;
localparam bit [11:0] REG_ADMIT_COUNT = 12'h0b0;
localparam bit [11:0] REG_ADMIT_HELD = 12'h0c0;
localparam bit [11:0] REG_ADMIT_CLASS = 12'h1c0;
localparam bit [31:0] ADMIT_CTRL_RESET = 32'h0000_4000;
localparam bit [31:0] ADMIT_CTRL_FIELDS = 32'h0000_7f01;
localparam bit [31:0] ADMIT_QUERY_FIELDS = 32'h0000_00ff;
localparam bit [31:0] ADMIT_LIMIT_RESET = 32'h3fff_ffff;
localparam bit [31:0] ADMIT_LIMIT_FIELDS = 32'h3fff_ffff;
localparam int ADMIT_REQUESTERS = 256;
localparam int ADMIT_CLASSES = 4;
localparam int ADMIT_TABLE_REGS = 16;
localparam int ADMIT_DEPTH = 4;
localparam int ADMIT_LIMIT_MAX = 2047;
localparam int ADMIT_LINES_MAX = 255;

// A fenced or illegal request leaving the input register also needs a
// place in the DECERR queue, which only response backpressure fills. This
// long after the last stall the queue has drained.
localparam int ADMIT_DECERR_DRAIN = 64;

// ----------------------------------------------------------------------------
// Observation points
// ----------------------------------------------------------------------------

wire         adm_valid_w = dut.u_amo_port.adm_valid;
wire [  7:0] adm_src_w = dut.u_amo_port.adm_src;
wire [  1:0] adm_class_w = dut.u_amo_port.adm_class;
wire         adm_counted_w = dut.u_amo_port.adm_counted;
wire         adm_held_w = dut.u_amo_port.adm_held;
wire [  3:0] adm_room_w = dut.u_admit.room;

// ----------------------------------------------------------------------------
// Register model
// ----------------------------------------------------------------------------

bit [31:0] rm_admit_ctrl = ADMIT_CTRL_RESET;
bit [31:0] rm_admit_query = 0;
bit [31:0] rm_admit_limit[ADMIT_CLASSES] = '{default: ADMIT_LIMIT_RESET};
bit [31:0] rm_admit_table[ADMIT_TABLE_REGS] = '{default: 0};
bit [31:0] rm_admit_held[ADMIT_CLASSES] = '{default: 0};

// Register values of the cycle before, as admission sees them, and of this
// cycle, taken before its write lands
bit [31:0] adm_prev_ctrl = ADMIT_CTRL_RESET;
bit [31:0] adm_prev_limit[ADMIT_CLASSES] = '{default: ADMIT_LIMIT_RESET};
bit [31:0] adm_cur_ctrl = ADMIT_CTRL_RESET;
bit [31:0] adm_cur_limit[ADMIT_CLASSES] = '{default: ADMIT_LIMIT_RESET};
bit [31:0] adm_cur_table[ADMIT_TABLE_REGS] = '{default: 0};

// ----------------------------------------------------------------------------
// Counts and the input register
// ----------------------------------------------------------------------------

// Counts at the start of this cycle and effective classes in it
int        adm_count[ADMIT_REQUESTERS] = '{default: 0};
int        adm_class_count[ADMIT_CLASSES] = '{default: 0};
int        adm_eff[ADMIT_REQUESTERS] = '{default: 0};

// Updates of this cycle, applied by admit_commit
int        adm_up_src = -1;
int        adm_up_class;
int        adm_down_src = -1;
int        adm_down_class;
int        adm_held_class = -1;

// The request held in the input register, from the cycle after its
// handshake to the cycle it leaves
amo_exp    adm_hold;
longint    adm_hold_since;
longint    adm_last_rsp_stall = -1000;

// Set for the accept checks: the admit vector of this cycle as seen
bit [255:0] adm_vector_seen;

// Statistics of the run
int        n_adm_at_once = 0;
int        n_adm_waited = 0;
int        n_adm_fenced = 0;
int        n_adm_fenced_held = 0;
int        n_adm_held_cycles = 0;
int        n_adm_vector_checked = 0;
int        n_adm_rule_checked = 0;
int        n_adm_class_deferred = 0;
int        n_adm_decerr_waits = 0;
int        adm_count_peak[ADMIT_CLASSES] = '{default: 0};

// Field access
function automatic bit adm_enable(bit [31:0] ctrl);
  return ctrl[0];
endfunction

function automatic int adm_yield_ops(bit [31:0] ctrl);
  return int'(ctrl[14:8]);
endfunction

function automatic int adm_req_limit(bit [31:0] limit);
  return int'(limit[10:0]);
endfunction

function automatic int adm_class_limit(bit [31:0] limit);
  return int'(limit[21:11]);
endfunction

function automatic int adm_lines_limit(bit [31:0] limit);
  return int'(limit[29:22]);
endfunction

function automatic int adm_table_class(bit [31:0] table_regs[ADMIT_TABLE_REGS], int r);
  return int'(table_regs[r/16][2*(r%16)+:2]);
endfunction

// Fenced by the register values of the cycle before
function automatic bit adm_fenced(int c);
  return adm_enable(adm_prev_ctrl) &&
      (adm_req_limit(adm_prev_limit[c]) == 0 || adm_class_limit(adm_prev_limit[c]) == 0);
endfunction

// Bit r of the admit vector in this cycle
function automatic bit adm_rule(int r, bit [3:0] room);
  int e = adm_eff[r];
  if (!room[e]) return 0;
  if (!adm_enable(adm_prev_ctrl)) return 1;
  return adm_count[r] < adm_req_limit(adm_prev_limit[e]) &&
      adm_class_count[e] < adm_class_limit(adm_prev_limit[e]);
endfunction

function automatic void admit_reset();
  rm_admit_ctrl  = ADMIT_CTRL_RESET;
  rm_admit_query = 0;
  foreach (rm_admit_limit[c]) rm_admit_limit[c] = ADMIT_LIMIT_RESET;
  foreach (rm_admit_table[i]) rm_admit_table[i] = 0;
  foreach (rm_admit_held[c]) rm_admit_held[c] = 0;
  adm_prev_ctrl = ADMIT_CTRL_RESET;
  foreach (adm_prev_limit[c]) adm_prev_limit[c] = ADMIT_LIMIT_RESET;
  adm_cur_ctrl = ADMIT_CTRL_RESET;
  foreach (adm_cur_limit[c]) adm_cur_limit[c] = ADMIT_LIMIT_RESET;
  foreach (adm_cur_table[i]) adm_cur_table[i] = 0;
  foreach (adm_count[r]) adm_count[r] = 0;
  foreach (adm_eff[r]) adm_eff[r] = 0;
  foreach (adm_class_count[c]) adm_class_count[c] = 0;
  adm_up_src     = -1;
  adm_down_src   = -1;
  adm_held_class = -1;
  adm_hold       = null;
endfunction

// ----------------------------------------------------------------------------
// Register monitor hooks
// ----------------------------------------------------------------------------

function automatic bit admit_mapped(bit [11:0] addr);
  if (addr[1:0] != 0) return 0;
  if (addr == REG_ADMIT_CTRL || addr == REG_ADMIT_QUERY) return 1;
  if (addr >= REG_ADMIT_LIMIT && addr < REG_ADMIT_HELD + 12'd16) return 1;
  return addr >= REG_ADMIT_CLASS && addr < REG_ADMIT_CLASS + 12'd64;
endfunction

// Contents in this cycle. COUNT and CLASS of the query are those of the
// requester in the register now.
function automatic bit [31:0] admit_rm_read(bit [11:0] addr, output bit mapped);
  int r = int'(rm_admit_query[7:0]);
  mapped = admit_mapped(addr);
  if (!mapped) return 0;
  if (addr == REG_ADMIT_CTRL) return rm_admit_ctrl;
  if (addr == REG_ADMIT_QUERY) return {5'd0, 11'(adm_count[r]), 6'd0, 2'(adm_eff[r]), rm_admit_query[7:0]};
  if (addr >= REG_ADMIT_CLASS) return rm_admit_table[(addr-REG_ADMIT_CLASS)/4];
  if (addr >= REG_ADMIT_HELD) return rm_admit_held[(addr-REG_ADMIT_HELD)/4];
  if (addr >= REG_ADMIT_COUNT) return 32'(adm_class_count[(addr-REG_ADMIT_COUNT)/4]);
  return rm_admit_limit[(addr-REG_ADMIT_LIMIT)/4];
endfunction

// A write in its access cycle, which holds from the next cycle
function automatic void admit_rm_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
  if (!admit_mapped(addr)) return;
  if (addr == REG_ADMIT_CTRL) begin
    rm_admit_ctrl = merge_bytes(rm_admit_ctrl, data, strb, ADMIT_CTRL_FIELDS);
  end else if (addr == REG_ADMIT_QUERY) begin
    rm_admit_query = merge_bytes(rm_admit_query, data, strb, ADMIT_QUERY_FIELDS);
  end else if (addr >= REG_ADMIT_CLASS) begin
    int        i = (addr - REG_ADMIT_CLASS) / 4;
    bit [31:0] now = merge_bytes(rm_admit_table[i], data, strb, '1);
    for (int k = 0; k < 16; k++)
      if (now[2*k+:2] != rm_admit_table[i][2*k+:2] && adm_count[16*i+k] > 0) n_adm_class_deferred++;
    rm_admit_table[i] = now;
  end else if (addr >= REG_ADMIT_HELD) begin
    if (strb != 0) rm_admit_held[(addr-REG_ADMIT_HELD)/4] = 0;
  end else if (addr >= REG_ADMIT_COUNT) begin
  end else begin
    int c = (addr - REG_ADMIT_LIMIT) / 4;
    rm_admit_limit[c] = merge_bytes(rm_admit_limit[c], data, strb, ADMIT_LIMIT_FIELDS);
  end
endfunction

// ----------------------------------------------------------------------------
// One cycle
// ----------------------------------------------------------------------------

// Checks of this cycle against the counts at its start. Runs ahead of the
// register monitor, so that rm_admit_* still hold the values of this cycle.
function automatic void admit_sample();
  bit       hs = amo_shown && amo_req_ready === 1'b1;
  amo_exp   ev = null;
  bit       must_show = 0;
  bit       want_counted = 0;
  bit       want_held = 0;
  int       want_class = 0;
  bit [3:0] room = adm_room_w;

  adm_up_src     = -1;
  adm_down_src   = -1;
  adm_held_class = -1;
  adm_cur_ctrl   = rm_admit_ctrl;
  adm_cur_limit  = rm_admit_limit;
  adm_cur_table  = rm_admit_table;
  if (amo_rsp_valid === 1'b1 && !rsp_ready_q) adm_last_rsp_stall = cycle;

  // Admit vector against the rule
  adm_vector_seen = amo_req_admit;
  if ($isunknown(room) || $isunknown(amo_req_admit)) begin
    fail($sformatf("admit vector or intake room unknown: room %b", room));
  end else begin
    n_adm_vector_checked++;
    for (int r = 0; r < ADMIT_REQUESTERS; r++) begin
      bit want = adm_rule(r, room);
      if (amo_req_admit[r] != want) begin
        fail($sformatf({"amo_req_admit[%0d] is %b, expected %b: effective class %0d, count %0d, ",
                        "class count %0d, room %b, ENABLE %0d REQ %0d CLASS %0d"}, r,
                       amo_req_admit[r], want, adm_eff[r], adm_count[r],
                       adm_class_count[adm_eff[r]], room, adm_enable(adm_prev_ctrl),
                       adm_req_limit(adm_prev_limit[adm_eff[r]]),
                       adm_class_limit(adm_prev_limit[adm_eff[r]])));
        break;
      end
    end
  end

  // The held request leaves when it is fenced or its bit is high
  if (adm_hold != null) begin
    int r = int'(adm_hold.src);
    int e = adm_eff[r];
    bit fence = adm_fenced(e);
    bit leave = fence || amo_req_admit[r];
    bit may_wait = (fence || !adm_hold.legal) && cycle - adm_last_rsp_stall < ADMIT_DECERR_DRAIN;
    n_adm_held_cycles++;
    adm_held_class = e;
    ev             = adm_hold;
    want_class     = e;
    want_held      = 1;
    want_counted   = !fence;
    if (amo_req_ready !== 1'b0)
      fail($sformatf("amo_req_ready is %b while tag %h of requester %0d is held", amo_req_ready,
                     adm_hold.tag, r));
    if (adm_valid_w === 1'b1 && !leave)
      fail($sformatf("held tag %h of requester %0d left the input register with its bit low and unfenced",
                     adm_hold.tag, r));
    if (adm_valid_w !== 1'b1 && leave) begin
      if (may_wait) n_adm_decerr_waits++;
      else
        fail($sformatf("held tag %h of requester %0d not %s in cycle %0d of its hold", adm_hold.tag,
                       r, fence ? "fenced" : "admitted with its bit high", cycle - adm_hold_since));
    end
  end else if (hs) begin
    int r = int'(amo_cur.src);
    int e = adm_eff[r];
    want_class = e;
    if (amo_req_admit[r] || adm_fenced(e)) begin
      ev           = amo_cur;
      must_show    = 1;
      want_counted = amo_req_admit[r];
    end else begin
      adm_hold       = amo_cur;
      adm_hold_since = cycle + 1;
      amo_cur.held   = 1;
    end
  end

  // The port's report of this cycle. A request taken with its bit high, or
  // fenced, is counted or not at its handshake whatever the port shows, and
  // a held one when the port shows it leaving.
  if (adm_valid_w !== 1'b1) begin
    if (adm_valid_w !== 1'b0) fail($sformatf("adm_valid is %b", adm_valid_w));
    else if (must_show) fail($sformatf("no admission shown for tag %h at its handshake", ev.tag));
  end else if (ev == null) begin
    fail($sformatf("admission shown for requester %0d with no request to admit", adm_src_w));
  end else if (adm_src_w != ev.src || adm_class_w != 2'(want_class) || adm_counted_w !== want_counted ||
               adm_held_w !== want_held) begin
    fail($sformatf({"admission of tag %h shows requester %0d class %0d counted %b held %b, expected ",
                    "requester %0d class %0d counted %b held %b"}, ev.tag, adm_src_w, adm_class_w,
                   adm_counted_w, adm_held_w, ev.src, want_class, want_counted, want_held));
  end
  if (ev != null && (must_show || adm_valid_w === 1'b1)) admit_event(ev, want_class, want_counted, want_held);

  // A counted response lowers the counts it was admitted under
  if (rsp_ready_q && amo_rsp_valid === 1'b1 && model.amo_out.exists(int'(amo_rsp_tag))) begin
    amo_exp e = model.amo_out[int'(amo_rsp_tag)];
    if (e.counted) begin
      adm_down_src   = int'(e.src);
      adm_down_class = e.adm_class;
    end else if (e.held && !e.fenced) begin
      fail($sformatf("response for tag %h while it is held in the input register", e.tag));
    end
  end
endfunction

// One admission or fence, with the admission rule
function automatic void admit_event(amo_exp e, int c, bit counted, bit held);
  int r = int'(e.src);
  e.adm_class = c;
  e.t_admit   = cycle;
  if (held) adm_hold = null;
  if (!counted) begin
    e.fenced = 1;
    if (held) n_adm_fenced_held++;
    else n_adm_fenced++;
    return;
  end
  if (held) n_adm_waited++;
  else n_adm_at_once++;
  if (adm_enable(adm_prev_ctrl)) begin
    n_adm_rule_checked++;
    if (adm_count[r] >= adm_req_limit(adm_prev_limit[c]))
      fail($sformatf("admission of tag %h raises requester %0d from %0d, at or above its REQ limit %0d",
                     e.tag, r, adm_count[r], adm_req_limit(adm_prev_limit[c])));
    if (adm_class_count[c] >= adm_class_limit(adm_prev_limit[c]))
      fail($sformatf("admission of tag %h raises class %0d from %0d, at or above its CLASS limit %0d",
                     e.tag, c, adm_class_count[c], adm_class_limit(adm_prev_limit[c])));
  end
  e.counted    = 1;
  e.admitted   = 1;
  adm_up_src   = r;
  adm_up_class = c;
  if (held) model.amo_admitted(e);
endfunction

// Counts, held cycles and effective classes for the next cycle, after the
// register monitor has applied this cycle's write and clear
function automatic void admit_commit();
  if (adm_held_class >= 0 && rm_admit_held[adm_held_class] != '1) rm_admit_held[adm_held_class]++;
  if (adm_up_src >= 0) begin
    adm_count[adm_up_src]++;
    adm_class_count[adm_up_class]++;
    if (adm_class_count[adm_up_class] > adm_count_peak[adm_up_class])
      adm_count_peak[adm_up_class] = adm_class_count[adm_up_class];
  end
  if (adm_down_src >= 0) begin
    if (adm_count[adm_down_src] == 0 || adm_class_count[adm_down_class] == 0)
      fail($sformatf("response of requester %0d class %0d with its count at zero", adm_down_src,
                     adm_down_class));
    else begin
      adm_count[adm_down_src]--;
      adm_class_count[adm_down_class]--;
    end
  end
  for (int r = 0; r < ADMIT_REQUESTERS; r++)
    if (adm_count[r] == 0) adm_eff[r] = adm_table_class(adm_cur_table, r);
  adm_prev_ctrl  = adm_cur_ctrl;
  adm_prev_limit = adm_cur_limit;
endfunction

// Cycle 0 after reset: every bit high and every class intake empty
int     admit_first_cycle = -1;
longint admit_release_at = -1;
int n_admit_first_checked = 0;

function automatic void admit_check_first();
  admit_first_cycle = -1;
  n_admit_first_checked++;
  if (amo_req_admit !== '1) fail($sformatf("amo_req_admit is %h in cycle 0 after reset", amo_req_admit));
  if (adm_room_w !== 4'hf) fail($sformatf("intake room is %b in cycle 0 after reset", adm_room_w));
endfunction

// ----------------------------------------------------------------------------
// Test helpers
// ----------------------------------------------------------------------------

task automatic admit_ctrl(bit enable, int yield_ops = 64);
  apb_write(REG_ADMIT_CTRL, {17'd0, 7'(yield_ops), 7'd0, enable});
endtask

task automatic admit_limit(int c, int req = ADMIT_LIMIT_MAX, int cls = ADMIT_LIMIT_MAX,
                           int lines = ADMIT_LINES_MAX);
  apb_write(REG_ADMIT_LIMIT + 12'(4 * c), {2'd0, 8'(lines), 11'(cls), 11'(req)});
endtask

// Read-modify-write of one entry, from the register model
task automatic admit_class(int r, int c);
  bit [31:0] v = rm_admit_table[r/16];
  v[2*(r%16)+:2] = 2'(c);
  apb_write(REG_ADMIT_CLASS + 12'(4 * (r / 16)), v);
endtask

function automatic int admit_count_of(int r);
  return adm_count[r];
endfunction

function automatic int admit_class_of(int r);
  return adm_eff[r];
endfunction

// Once every request is answered, nothing is counted or held
function automatic void admit_final();
  if (adm_hold != null) fail($sformatf("tag %h of requester %0d still held at the end", adm_hold.tag,
                                       adm_hold.src));
  foreach (adm_class_count[c])
    if (adm_class_count[c] != 0) fail($sformatf("class %0d count %0d at the end", c, adm_class_count[c]));
  $display("admit: %0d admitted at once, %0d waited, %0d fenced at the handshake, %0d fenced held, %0d held cycles",
           n_adm_at_once, n_adm_waited, n_adm_fenced, n_adm_fenced_held, n_adm_held_cycles);
  $display("admit: %0d vectors checked, %0d admissions checked against the limits, %0d class writes deferred, %0d DECERR waits, class peaks %0d %0d %0d %0d",
           n_adm_vector_checked, n_adm_rule_checked, n_adm_class_deferred, n_adm_decerr_waits,
           adm_count_peak[0], adm_count_peak[1], adm_count_peak[2], adm_count_peak[3]);
endfunction
