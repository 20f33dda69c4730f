// ============================================================================
// tb_retain.svh : retained line cache registers, monitor and checks
// ============================================================================

// Test interface
//   retain_setup          write RETAIN_CTRL
//   retain_counters       read the four counters
//   ret_lookups_in        lookups of one pipeline
//   ret_served_in         served reads of one pipeline
//   ret_served_of         served reads of one line
//   sched_reads_in        read commands of one pipeline
//   sched_reads_of        read commands of one line
//   retain_final          counters against the monitor

localparam bit [11:0] REG_RETAIN_CTRL = 12'h070;
localparam bit [11:0] REG_RETAIN_LOOKUP0 = 12'h074;
localparam bit [11:0] REG_RETAIN_HIT0 = 12'h078;
localparam bit [11:0] REG_RETAIN_LOOKUP1 = 12'h07c;
localparam bit [11:0] REG_RETAIN_HIT1 = 12'h080;
localparam bit [31:0] RETAIN_CTRL_RESET = 32'h0000_0200;
localparam bit [31:0] RETAIN_CTRL_FIELDS = 32'h0000_ff01;

// A read command this soon after a served read of its line belongs to the
// same residency. A lookup that missed may still wait for served codewords
// and read credits, so its command is only looked for within a long bound.
localparam int RETAIN_SAME_RESIDENCY = 4;
localparam int RETAIN_MISS_TO_COMMAND = 2000;

typedef struct {
  bit [32:0] line;
  bit [6:0]  id;
  longint    at;
} ret_lookup_t;

// ----------------------------------------------------------------------------
// Observation point
// ----------------------------------------------------------------------------

wire        ret_lookup_valid[2];
wire        ret_hit_valid   [2];
wire [32:0] ret_line        [2];
wire [ 6:0] ret_id          [2];
wire        ret_repair_valid[2];

assign ret_lookup_valid[0] = dut.u_pipe0.ret_lookup_valid;
assign ret_hit_valid[0]    = dut.u_pipe0.ret_hit_valid;
assign ret_line[0]         = dut.u_pipe0.ret_line;
assign ret_id[0]           = dut.u_pipe0.ret_id;
assign ret_lookup_valid[1] = dut.u_pipe1.ret_lookup_valid;
assign ret_hit_valid[1]    = dut.u_pipe1.ret_hit_valid;
assign ret_line[1]         = dut.u_pipe1.ret_line;
assign ret_id[1]           = dut.u_pipe1.ret_id;
assign ret_repair_valid[0] = dut.u_pipe0.ret_repair_valid;
assign ret_repair_valid[1] = dut.u_pipe1.ret_repair_valid;

// ----------------------------------------------------------------------------
// Register model and monitor state
// ----------------------------------------------------------------------------

bit [31:0]   rm_retain_ctrl = RETAIN_CTRL_RESET;
bit [31:0]   rm_retain_lookup[2] = '{0, 0};
bit [31:0]   rm_retain_hit[2] = '{0, 0};
bit          retain_step_lookup[2] = '{0, 0};
bit          retain_step_hit[2] = '{0, 0};

// Settings of the common setup
bit          retain_args = 0;
int          retain_args_min_ops = 2;
bit          retain_used = 0;

// Counts since the start of the run, and at the last reset
longint      ret_lookups[2] = '{0, 0};
longint      ret_served[2] = '{0, 0};
longint      ret_sched_reads[2] = '{0, 0};
longint      ret_lookups_at_reset[2] = '{0, 0};
longint      ret_served_at_reset[2] = '{0, 0};
int          ret_served_line[2][bit [32:0]];
int          ret_reads_line[2][bit [32:0]];
longint      ret_last_hit[2][bit [32:0]];
int          ret_repairs[2] = '{0, 0};
bit [33:0]   ret_repaired[$];
ret_lookup_t ret_misses[2][$];

function automatic int ret_lookups_in(int sub);
  return int'(ret_lookups[sub]);
endfunction

function automatic int ret_served_in(int sub);
  return int'(ret_served[sub]);
endfunction

function automatic int ret_served_of(int sub, bit [32:0] line);
  return ret_served_line[sub].exists(line) ? ret_served_line[sub][line] : 0;
endfunction

function automatic int sched_reads_in(int sub);
  return int'(ret_sched_reads[sub]);
endfunction

function automatic int sched_reads_of(int sub, bit [32:0] line);
  return ret_reads_line[sub].exists(line) ? ret_reads_line[sub][line] : 0;
endfunction

// ----------------------------------------------------------------------------
// Register access
// ----------------------------------------------------------------------------

task automatic retain_setup(input bit enable, input int min_ops);
  if (enable) retain_used = 1;
  apb_write(REG_RETAIN_CTRL, {16'd0, 8'(min_ops), 7'd0, enable});
endtask

task automatic retain_counters(output int unsigned lookups[2], output int unsigned hits[2]);
  bit [31:0] d;
  bit        e;
  apb_read(REG_RETAIN_LOOKUP0, d, e);
  lookups[0] = d;
  apb_read(REG_RETAIN_HIT0, d, e);
  hits[0] = d;
  apb_read(REG_RETAIN_LOOKUP1, d, e);
  lookups[1] = d;
  apb_read(REG_RETAIN_HIT1, d, e);
  hits[1] = d;
endtask

// The cache as the plusargs ask for it, at the start and after each reset
task automatic retain_from_args();
  int on = 0;
  if ($value$plusargs("RETAIN=%d", on)) retain_args = (on != 0);
  void'($value$plusargs("RETAIN_MIN_OPS=%d", retain_args_min_ops));
  if (retain_args) retain_setup(1, retain_args_min_ops);
endtask

// Register model, called from the register monitor
function automatic bit [31:0] retain_rm_read(bit [11:0] addr, output bit mapped);
  mapped = 1;
  case (addr)
    REG_RETAIN_CTRL:    return rm_retain_ctrl;
    REG_RETAIN_LOOKUP0: return rm_retain_lookup[0];
    REG_RETAIN_HIT0:    return rm_retain_hit[0];
    REG_RETAIN_LOOKUP1: return rm_retain_lookup[1];
    REG_RETAIN_HIT1:    return rm_retain_hit[1];
    default: begin
      mapped = 0;
      return 32'd0;
    end
  endcase
endfunction

function automatic void retain_rm_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
  if (addr == REG_RETAIN_CTRL) rm_retain_ctrl = merge_bytes(rm_retain_ctrl, data, strb, RETAIN_CTRL_FIELDS);
endfunction

// The counts of a cycle show from the next one
function automatic void retain_rm_events();
  for (int p = 0; p < 2; p++) begin
    if (retain_step_lookup[p] && rm_retain_lookup[p] != '1) rm_retain_lookup[p]++;
    if (retain_step_hit[p] && rm_retain_hit[p] != '1) rm_retain_hit[p]++;
    retain_step_lookup[p] = 0;
    retain_step_hit[p]    = 0;
  end
endfunction

function automatic void retain_reset();
  rm_retain_ctrl = RETAIN_CTRL_RESET;
  for (int p = 0; p < 2; p++) begin
    rm_retain_lookup[p]     = 0;
    rm_retain_hit[p]        = 0;
    retain_step_lookup[p]   = 0;
    retain_step_hit[p]      = 0;
    ret_lookups_at_reset[p] = ret_lookups[p];
    ret_served_at_reset[p]  = ret_served[p];
    ret_misses[p].delete();
    ret_last_hit[p].delete();
  end
endfunction

// ----------------------------------------------------------------------------
// One cycle, before the register monitor
// ----------------------------------------------------------------------------

function automatic void retain_sample();
  bit enabled = rm_retain_ctrl[0];
  for (int p = 0; p < 2; p++) begin
    bit [33:0] l = {ret_line[p], p[0]};

    if (ret_lookup_valid[p] !== 1'b1 && ret_lookup_valid[p] !== 1'b0)
      fail($sformatf("pipe %0d ret_lookup_valid is %b", p, ret_lookup_valid[p]));
    if (ret_hit_valid[p] !== 1'b1 && ret_hit_valid[p] !== 1'b0)
      fail($sformatf("pipe %0d ret_hit_valid is %b", p, ret_hit_valid[p]));
    if (ret_hit_valid[p] === 1'b1 && ret_lookup_valid[p] !== 1'b1)
      fail($sformatf("pipe %0d served read of line %h without a lookup", p, l));

    // A repaired patrol read comes with its uncorrectable patrol event
    if (ret_repair_valid[p] === 1'b1) begin
      bit [33:0] e = {err_line[p], p[0]};
      ret_repairs[p]++;
      if (err_valid[p] !== 1'b1 || err_patrol[p] !== 1'b1 || err_status[p] !== 2'(DEC_UE))
        fail($sformatf("pipe %0d ret_repair_valid without an uncorrectable patrol event", p));
      else begin
        ret_repaired.push_back(e);
        model.repaired(e);
      end
    end else if (ret_repair_valid[p] !== 1'b0) begin
      fail($sformatf("pipe %0d ret_repair_valid is %b", p, ret_repair_valid[p]));
    end

    // Lookups
    if (ret_lookup_valid[p] === 1'b1) begin
      ret_lookup_t k;
      if (!enabled) fail($sformatf("pipe %0d lookup of line %h with RETAIN_CTRL.ENABLE clear", p, l));
      ret_lookups[p]++;
      retain_step_lookup[p] = 1;
      k.line = ret_line[p];
      k.id   = ret_id[p];
      k.at   = cycle;
      for (int i = 0; i < ret_misses[p].size(); i++)
        if (ret_misses[p][i].line == k.line)
          fail($sformatf("pipe %0d line %h looked up again while its read of cycle %0d is unsent", p,
                         l, ret_misses[p][i].at));
      if (ret_hit_valid[p] !== 1'b1) ret_misses[p].push_back(k);
    end

    // Served reads start a residency like a read command
    if (ret_hit_valid[p] === 1'b1) begin
      ret_served[p]++;
      retain_step_hit[p] = 1;
      if (ret_served_line[p].exists(ret_line[p])) ret_served_line[p][ret_line[p]]++;
      else ret_served_line[p][ret_line[p]] = 1;
      ret_last_hit[p][ret_line[p]] = cycle;
      if (sched[p].line_busy.exists(l))
        fail($sformatf("pipe %0d line %h served by the cache while its DRAM %s is outstanding", p, l,
                       sched[p].line_busy[l].is_write ? "write" : "read"));
      if (sched[p].id_busy.exists(sched[p].id_key(0, ret_id[p])))
        fail($sformatf("pipe %0d served read of line %h with read ID %0d, which a DRAM read holds", p,
                       l, ret_id[p]));
      acc_kinds.delete(l);
      model.read_served(l);
    end

    // Read commands
    if (sch_rd_cmd_valid[p] === 1'b1) begin
      bit [32:0] a = sch_rd_cmd_addr[p];
      ret_sched_reads[p]++;
      if (ret_reads_line[p].exists(a)) ret_reads_line[p][a]++;
      else ret_reads_line[p][a] = 1;
      if (ret_last_hit[p].exists(a) && cycle - ret_last_hit[p][a] <= RETAIN_SAME_RESIDENCY)
        fail($sformatf("pipe %0d line %h read from DRAM %0d cycles after the cache served it", p,
                       {a, p[0]}, cycle - ret_last_hit[p][a]));
      for (int i = 0; i < ret_misses[p].size(); i++) begin
        if (ret_misses[p][i].line == a) begin
          if (ret_misses[p][i].id != sch_rd_cmd_id[p])
            fail($sformatf("pipe %0d line %h looked up with ID %0d, sent with ID %0d", p, {a, p[0]},
                           ret_misses[p][i].id, sch_rd_cmd_id[p]));
          ret_misses[p].delete(i);
          break;
        end
      end
    end
    if (ret_misses[p].size() > 0 && cycle - ret_misses[p][0].at > RETAIN_MISS_TO_COMMAND) begin
      fail($sformatf("pipe %0d line %h missed the cache in cycle %0d and was never sent", p,
                     {ret_misses[p][0].line, p[0]}, ret_misses[p][0].at));
      void'(ret_misses[p].pop_front());
    end
  end
endfunction

// ----------------------------------------------------------------------------
// End of a test
// ----------------------------------------------------------------------------

task automatic retain_final();
  int unsigned lookups[2];
  int unsigned hits[2];
  if (!retain_used) return;
  if (retain_args && ret_lookups[0] + ret_lookups[1] == 0)
    fail("the retained line cache was enabled and saw no lookup");
  retain_counters(lookups, hits);
  for (int p = 0; p < 2; p++) begin
    longint want_lookups = ret_lookups[p] - ret_lookups_at_reset[p];
    longint want_hits = ret_served[p] - ret_served_at_reset[p];
    $display("retain: pipe %0d lookups %0d hits %0d since reset, read commands %0d in the run", p,
             lookups[p], hits[p], ret_sched_reads[p]);
    if (longint'(lookups[p]) != want_lookups || longint'(hits[p]) != want_hits)
      fail($sformatf("pipe %0d RETAIN_LOOKUP %0d and RETAIN_HIT %0d, the monitor saw %0d and %0d", p,
                     lookups[p], hits[p], want_lookups, want_hits));
    if (ret_misses[p].size() > 0)
      fail($sformatf("pipe %0d: %0d lookups that missed were never sent, first line %h", p,
                     ret_misses[p].size(), {ret_misses[p][0].line, p[0]}));
  end
endtask
