// ============================================================================
// snd_tb_pkg.sv : scheduler model and traffic generators
// ============================================================================

package snd_tb_pkg;

  import snd_ecc_model_pkg::*;
  import snd_ref_model_pkg::*;

  // Injected error kinds
  localparam int ERR_NONE = 0;
  localparam int ERR_BIT = 1;
  localparam int ERR_DEVICE = 2;
  localparam int ERR_TWO_DEVICES = 3;
  localparam int ERR_UNIFORM = 4;
  localparam int ERR_X8 = 5;
  localparam int ERR_KINDS = 6;

  // Faults of one x8 device on chosen DQs and beats
  localparam int X8_STUCK0 = 0;
  localparam int X8_STUCK1 = 1;
  localparam int X8_FLIP = 2;
  localparam int X8_FAULT_KINDS = 3;

  typedef struct {
    int        device;
    bit [7:0]  dqs;
    int        kind;
    bit [15:0] beats;
    int        rate;
  } x8_fault_t;

  // ==========================================================================
  // Scheduler and DRAM model, one per subchannel
  // ==========================================================================

  class sched_cmd;
    bit        is_write;
    bit [32:0] addr;
    bit [33:0] line;
    bit [6:0]  id;
    cw_t       data;
    bit        x8;
    longint    t_cmd;
    longint    t_take;
    longint    t_due;
  endclass

  class sched_model;
    int           sub;
    snd_ref_model model;

    // Settings
    int           rd_credits = 32;
    int           wr_credits = 32;
    int           rd_lat_min = 20;
    int           rd_lat_max = 160;
    int           wr_lat_min = 10;
    int           wr_lat_max = 120;
    int           take_max = 3;
    int           grant_gap = 0;
    bit           hold_wr = 0;
    bit           hold_done = 0;
    int           hold_done_until = 0;
    bit           write_lands_on_reset = 0;
    int           pm_bit = 0;
    int           pm_device = 0;
    int           pm_two = 0;
    int           force_err[bit [33:0]];
    int           transient_err[bit [33:0]];
    cw_t          force_pattern[bit [33:0]];
    cw_t          persist_pattern[bit [33:0]];
    longint       due_at[bit [33:0]];
    int           err_device_only = -1;

    // x8 device faults: random ones per read, persistent ones on one line
    // or on every line, and one on the next read of a line only
    int           pm_x8 = 0;
    int           pm_x8_persist = 0;
    int           x8_device_only = -1;
    x8_fault_t    x8_line_fault[bit [33:0]];
    x8_fault_t    x8_line_once[bit [33:0]];
    x8_fault_t    x8_sub_fault[$];

    // Set while MODE.ECC_X8 may change under traffic. A faulty read is then
    // returned only when it decodes to the same line in both modes.
    bit           x8_agree = 0;

    // Queues
    sched_cmd     waiting[$];
    sched_cmd     flight[$];
    sched_cmd     rd_ret[$];
    sched_cmd     wr_ret[$];
    int           rd_owed;
    int           wr_owed;
    int           engine_rd;
    int           engine_wr;
    bit           id_busy[int];
    sched_cmd     line_busy[bit [33:0]];

    // Outputs for the next cycle
    bit           o_rd_credit;
    bit           o_wr_credit;
    bit           o_rd_valid;
    bit [6:0]     o_rd_id;
    cw_t          o_rd_data;
    bit           o_wr_done;
    bit [6:0]     o_wr_id;
    bit [33:0]    last_rd_line;
    int           marked_bias = 70;

    // Counts
    int           n_rd;
    int           n_wr;
    int           n_injected[ERR_KINDS];
    int           n_ue_injected;
    int           n_skipped;
    int           n_forced;
    int           n_persistent;
    int           n_x8_reads;
    int           n_x8_outcome[4];
    int           n_x8_skipped;
    int           n_x8_miscorrected;
    int           n_x8_mode_skipped;
    int           n_id_shared;
    int           wr_out;
    int           wr_out_most;
    longint       wr_out_most_cycle;
    longint       last_cmd_cycle;
    longint       wr_done_cycle[bit [33:0]];

    function new(int sub, snd_ref_model model);
      this.sub   = sub;
      this.model = model;
      reset();
    endfunction

    function bit [33:0] chan_line(bit [32:0] addr);
      return {addr, sub[0]};
    endfunction

    function bit idle();
      return waiting.size() == 0 && flight.size() == 0 && rd_ret.size() == 0 &&
          wr_ret.size() == 0;
    endfunction

    // Drop every command. A write still queued lands or is lost at random,
    // as either is allowed.
    function void reset();
      foreach (waiting[i]) land_on_reset(waiting[i]);
      foreach (flight[i]) land_on_reset(flight[i]);
      waiting.delete();
      flight.delete();
      rd_ret.delete();
      wr_ret.delete();
      id_busy.delete();
      line_busy.delete();
      wr_out      = 0;
      rd_owed     = rd_credits;
      wr_owed     = wr_credits;
      engine_rd   = 0;
      engine_wr   = 0;
      o_rd_credit = 0;
      o_wr_credit = 0;
      o_rd_valid  = 0;
      o_wr_done   = 0;
    endfunction

    function void land_on_reset(sched_cmd c);
      if (c.is_write && (write_lands_on_reset || $urandom_range(0, 1))) model.dram.write(c.line, c.data);
    endfunction

    // ------------------------------------------------------------------------
    // Error injection
    // ------------------------------------------------------------------------

    function cw_t device_error(int dev, bit uniform);
      cw_t  e = '0;
      sym_t u = sym_t'($urandom_range(1, 255));
      int   hit = $urandom_range(0, 7);
      for (int j = 0; j < 8; j++) begin
        sym_t s = uniform ? u : ((j == hit || $urandom_range(0, 1)) ? sym_t'($urandom_range(1, 255)) : 8'h00);
        e = put_sym(e, dev, j, s);
      end
      return e;
    endfunction

    // Stuck DQs give an error that depends on the stored codeword
    function cw_t make_error(int kind, cw_t stored = '0);
      cw_t e = '0;
      case (kind)
        ERR_BIT: begin
          if (err_device_only >= 0)
            e[40*$urandom_range(0, 15)+4*err_device_only+$urandom_range(0, 3)] = 1'b1;
          else e[$urandom_range(0, 639)] = 1'b1;
        end
        ERR_DEVICE: begin
          int dev = $urandom_range(0, 9);
          if (mark_on(sub) && $urandom_range(0, 99) < marked_bias) dev = mark_dev[sub];
          if (err_device_only >= 0) dev = err_device_only;
          e = device_error(dev, 0);
        end
        ERR_UNIFORM: e = device_error((err_device_only >= 0) ? err_device_only : $urandom_range(0, 9), 1);
        ERR_X8: e = x8_error(stored, x8_random_fault());
        ERR_TWO_DEVICES: begin
          int   d1 = $urandom_range(0, 9);
          int   d2 = (d1 + $urandom_range(1, 9)) % 10;
          int   j = $urandom_range(0, 7);
          e = device_error(d1, 0) ^ device_error(d2, 0);
          e = put_sym(e, d1, j, sym_t'($urandom_range(1, 255)));
          e = put_sym(e, d2, j, sym_t'($urandom_range(1, 255)));
        end
        default: ;
      endcase
      return e;
    endfunction

    function int pick_kind();
      int r = $urandom_range(0, 999);
      if (r < pm_bit) return ERR_BIT;
      r -= pm_bit;
      if (r < pm_device) return ($urandom_range(0, 3) == 0) ? ERR_UNIFORM : ERR_DEVICE;
      r -= pm_device;
      if (r < pm_two) return ERR_TWO_DEVICES;
      r -= pm_two;
      if (r < pm_x8) return ERR_X8;
      return ERR_NONE;
    endfunction

    // A correctable error must decode to the stored value. An uncorrectable
    // one is only used where the fill's epoch is known to start at the
    // model's anchor, and it is kept in the DRAM so that every later fill
    // of the line sees the same raw data.
    function cw_t read_data(bit [33:0] line, bit epoch_known);
      cw_t   stored = model.dram.read(line);
      lval_t want = model.dram.value(line);
      int    kind = ERR_NONE;
      bit    forced = 0;
      if (transient_err.exists(line)) begin
        kind = transient_err[line];
        transient_err.delete(line);
        return read_transient(line, stored, want, kind, epoch_known);
      end
      if (force_pattern.exists(line)) begin
        cw_t pattern = force_pattern[line];
        force_pattern.delete(line);
        return read_pattern(line, stored, want, pattern, epoch_known);
      end
      if (x8_line_once.exists(line)) begin
        x8_fault_t f = x8_line_once[line];
        x8_line_once.delete(line);
        return read_x8_transient(line, stored, want, f, epoch_known);
      end
      if (persist_pattern.exists(line)) return read_persist(line, stored, want);
      if (force_err.exists(line)) begin
        kind   = force_err[line];
        forced = 1;
        force_err.delete(line);
      end else if (!model.dram.is_corrupt(line)) begin
        if (x8_persistent_on(line)) return read_x8_persistent(line, stored, want, epoch_known);
        kind = pick_kind();
      end
      if (kind == ERR_NONE) return stored;
      for (int attempt = 0; attempt < 16; attempt++) begin
        cw_t   bad = stored ^ make_error(kind, stored);
        int    status;
        int    device;
        bit    marked;
        line_t data;
        if (!modes_agree(bad)) begin
          n_x8_mode_skipped++;
          continue;
        end
        decode_now(bad, sub, status, data, device, marked);
        if (status == DEC_CLEAN || status == DEC_CORRECTED) begin
          if (!want.poison && data == want.data) begin
            n_injected[kind]++;
            note($sformatf("sub %0d line %h read with error kind %0d, decodes %0d device %0d marked %0d",
                           sub, line, kind, status, device, marked));
            return bad;
          end
        end else if (status == DEC_POISON && want.poison && data == want.data) begin
          n_injected[kind]++;
          return bad;
        end else if (epoch_known) begin
          lval_t raw;
          raw.data   = data;
          raw.poison = 1;
          model.dram.mem[line] = bad;
          model.dram.corrupt[line] = 1;
          model.fault_on_read(line, raw);
          n_injected[kind]++;
          n_ue_injected++;
          return bad;
        end
      end
      n_skipped++;
      if (forced) fail($sformatf("could not inject error kind %0d into line %h", kind, line));
      return stored;
    endfunction

    // An error of the given kind in the one codeword returned, which leaves
    // the DRAM content as it was. Only the residency of this read sees it.
    function cw_t read_transient(bit [33:0] line, cw_t stored, lval_t want, int kind,
                                 bit epoch_known);
      for (int attempt = 0; attempt < 64; attempt++) begin
        cw_t   bad = stored ^ make_error(kind, stored);
        int    status;
        int    device;
        bit    marked;
        line_t data;
        lval_t raw;
        decode_now(bad, sub, status, data, device, marked);
        raw.data   = data;
        raw.poison = (status == DEC_UE || status == DEC_POISON);
        if (raw == want) continue;
        if (!epoch_known) begin
          fail($sformatf("could not inject a transient error into line %h: its fill epoch is unknown",
                         line));
          return stored;
        end
        model.fill_transient(line, raw, want);
        n_injected[kind]++;
        n_ue_injected++;
        note($sformatf("sub %0d line %h read with a transient error kind %0d, decodes %0d", sub, line,
                       kind, status));
        return bad;
      end
      fail($sformatf("could not inject a transient error kind %0d into line %h", kind, line));
      return stored;
    endfunction

    // A given error pattern on the next read of a line. An outcome other than
    // the stored value is kept in the DRAM, as for a random uncorrectable one.
    function cw_t read_pattern(bit [33:0] line, cw_t stored, lval_t want, cw_t pattern,
                               bit epoch_known);
      cw_t   bad = stored ^ pattern;
      int    status;
      int    device;
      bit    marked;
      line_t data;
      lval_t raw;
      decode_now(bad, sub, status, data, device, marked);
      n_forced++;
      note($sformatf("sub %0d line %h read with a given pattern, decodes %0d device %0d marked %0d",
                     sub, line, status, device, marked));
      raw.data   = data;
      raw.poison = (status == DEC_UE || status == DEC_POISON);
      if (raw == want) return bad;
      if (!epoch_known) begin
        fail($sformatf("could not inject a given pattern into line %h: its fill epoch is unknown",
                       line));
        return stored;
      end
      model.dram.mem[line] = bad;
      model.dram.corrupt[line] = 1;
      model.fault_on_read(line, raw);
      n_ue_injected++;
      return bad;
    endfunction

    // A correctable pattern on every read of a line, as a failed device
    // gives it, whatever the engine writes to the line
    function cw_t read_persist(bit [33:0] line, cw_t stored, lval_t want);
      cw_t   bad = stored ^ persist_pattern[line];
      int    status;
      lval_t raw = outcome(bad, ecc_x8, status);
      if (raw != want || status == DEC_UE) begin
        fail($sformatf("persistent pattern on line %h decodes %0d, not to the stored line", line,
                       status));
        return stored;
      end
      n_forced++;
      note($sformatf("sub %0d line %h read through its persistent pattern, decodes %0d", sub, line,
                     status));
      return bad;
    endfunction

    // Two failed devices in the stored codeword of an idle line, kept until
    // the line is written again, so that every DRAM read of it until then is
    // uncorrectable. Returns 0 when the line is busy at the scheduler, or
    // already faulty or poisoned in DRAM.
    function bit corrupt_line(bit [33:0] line);
      cw_t stored = model.dram.read(line);
      if (line_busy.exists(line) || model.dram.is_corrupt(line) || model.dram.value(line).poison ||
          model.get(line).tracked())
        return 0;
      for (int attempt = 0; attempt < 64; attempt++) begin
        cw_t   bad = stored ^ make_error(ERR_TWO_DEVICES);
        int    status;
        int    device;
        bit    marked;
        lval_t raw;
        decode_now(bad, sub, status, raw.data, device, marked);
        if (status != DEC_UE) continue;
        raw.poison = 1;
        model.dram.mem[line] = bad;
        model.dram.corrupt[line] = 1;
        model.dram_lost(line, raw);
        n_persistent++;
        note($sformatf("sub %0d line %h: two devices failed in the DRAM copy", sub, line));
        return 1;
      end
      fail($sformatf("could not make line %h uncorrectable with two devices", line));
      return 0;
    endfunction

    // ------------------------------------------------------------------------
    // x8 device faults
    // ------------------------------------------------------------------------

    // x8 device j drives DQs [8j+7:8j] of every beat
    function cw_t x8_error(cw_t stored, x8_fault_t f);
      cw_t e = '0;
      for (int b = 0; b < BEATS; b++) begin
        bit [7:0] flips = 8'($urandom());
        if (!f.beats[b]) continue;
        if (f.kind == X8_FLIP && (flips & f.dqs) == 0) flips = f.dqs;
        for (int q = 0; q < X8_DQS; q++) begin
          int at = BEAT_W * b + X8_DQS * f.device + q;
          if (!f.dqs[q]) continue;
          case (f.kind)
            X8_STUCK0: e[at] = stored[at];
            X8_STUCK1: e[at] = !stored[at];
            default:   e[at] = flips[q];
          endcase
        end
      end
      return e;
    endfunction

    // Any DQ subset of one device, stuck or flipping in some beats
    function x8_fault_t x8_random_fault();
      x8_fault_t f;
      int        shape = $urandom_range(0, 3);
      f.device = (x8_device_only >= 0) ? x8_device_only : $urandom_range(0, X8_DEVICES - 1);
      f.kind   = $urandom_range(0, X8_FAULT_KINDS - 1);
      case (shape)
        0: f.dqs = 8'h1 << $urandom_range(0, 7);
        1: f.dqs = $urandom_range(0, 1) ? 8'h0f : 8'hf0;
        2: f.dqs = 8'hff;
        default: f.dqs = 8'($urandom_range(1, 255));
      endcase
      if (f.kind == X8_FLIP) begin
        f.beats = 16'h1 << $urandom_range(0, 15);
        if ($urandom_range(0, 1)) f.beats = 16'($urandom_range(1, 16'hffff));
      end else begin
        f.beats = '1;
      end
      return f;
    endfunction

    // Faults set by tests. A persistent fault acts on every read until
    // cleared. A fault on the next read only leaves the DRAM copy as it is,
    // and the test ends its residency with model.transient_over, as for
    // transient_err.
    function void x8_fault_line(bit [33:0] line, int device, bit [7:0] dqs, int kind,
                                bit [15:0] beats = '1, bit persistent = 1);
      x8_fault_t f;
      f.device = device;
      f.dqs    = dqs;
      f.kind   = kind;
      f.beats  = beats;
      if (persistent) x8_line_fault[line] = f;
      else x8_line_once[line] = f;
    endfunction

    // A rate below 1000 per thousand reads makes the fault intermittent
    function void x8_fault_all(int device, bit [7:0] dqs, int kind, bit [15:0] beats = '1,
                               int rate = 1000);
      x8_fault_t f;
      f.device = device;
      f.dqs    = dqs;
      f.kind   = kind;
      f.beats  = beats;
      f.rate   = rate;
      x8_sub_fault.push_back(f);
    endfunction

    function void x8_fault_clear();
      x8_line_fault.delete();
      x8_line_once.delete();
      x8_sub_fault.delete();
    endfunction

    function bit x8_persistent_on(bit [33:0] line);
      if (pm_x8_persist > 0 && !x8_line_fault.exists(line) &&
          $urandom_range(0, 999) < pm_x8_persist)
        x8_line_fault[line] = x8_random_fault();
      return x8_line_fault.exists(line) || x8_sub_fault.size() > 0;
    endfunction

    // The line a fill of cw gives, as the engine sees it
    function lval_t outcome(cw_t cw, bit x8, output int status);
      int    device;
      bit    marked;
      lval_t v;
      decode_mode(cw, x8, mark_on(sub), mark_dev[sub], status, v.data, device, marked);
      v.poison = (status == DEC_UE || status == DEC_POISON);
      return v;
    endfunction

    function bit modes_agree(cw_t cw);
      int status_x4;
      int status_x8;
      if (!x8_agree) return 1;
      return outcome(cw, 0, status_x4) == outcome(cw, 1, status_x8) &&
          (status_x4 == DEC_UE) == (status_x8 == DEC_UE);
    endfunction

    function cw_t x8_apply(cw_t stored, bit [33:0] line);
      cw_t bad = stored;
      if (x8_line_fault.exists(line)) bad ^= x8_error(bad, x8_line_fault[line]);
      foreach (x8_sub_fault[i])
        if (x8_sub_fault[i].rate >= 1000 || $urandom_range(0, 999) < x8_sub_fault[i].rate)
          bad ^= x8_error(bad, x8_sub_fault[i]);
      return bad;
    endfunction

    // A read through persistent faults. Flips are drawn again for each
    // attempt. An uncorrectable outcome is kept in the DRAM as for a random
    // uncorrectable error, and it needs the fill's epoch. A miscorrection is
    // drawn again, as the random kinds do, so these reads never return one.
    function cw_t read_x8_persistent(bit [33:0] line, cw_t stored, lval_t want, bit epoch_known);
      for (int attempt = 0; attempt < 16; attempt++) begin
        cw_t   bad = x8_apply(stored, line);
        int    status;
        lval_t raw;
        if (bad == stored) return stored;
        if (!modes_agree(bad)) begin
          n_x8_mode_skipped++;
          continue;
        end
        raw = outcome(bad, ecc_x8, status);
        if (status == DEC_CLEAN || status == DEC_CORRECTED) begin
          if (raw == want) begin
            n_x8_reads++;
            n_x8_outcome[status]++;
            return bad;
          end
          n_x8_miscorrected++;
          continue;
        end
        if (status == DEC_POISON && raw == want) begin
          n_x8_reads++;
          n_x8_outcome[status]++;
          return bad;
        end
        if (!epoch_known) continue;
        n_x8_reads++;
        n_x8_outcome[status]++;
        model.dram.mem[line] = bad;
        model.dram.corrupt[line] = 1;
        model.fault_on_read(line, raw);
        n_injected[ERR_X8]++;
        n_ue_injected++;
        note($sformatf("sub %0d line %h read through an x8 device fault, decodes %0d", sub, line,
                       status));
        return bad;
      end
      n_x8_skipped++;
      return stored;
    endfunction

    function cw_t read_x8_transient(bit [33:0] line, cw_t stored, lval_t want, x8_fault_t f,
                                    bit epoch_known);
      cw_t   bad = stored ^ x8_error(stored, f);
      int    status;
      lval_t raw = outcome(bad, ecc_x8, status);
      n_x8_reads++;
      n_x8_outcome[status]++;
      if (!modes_agree(bad))
        fail($sformatf("x8 fault on line %h decodes differently in the two modes", line));
      if (raw == want && status != DEC_UE) return bad;
      if (!epoch_known) begin
        fail($sformatf("could not inject an x8 device fault into line %h: its fill epoch is unknown",
                       line));
        return stored;
      end
      model.fill_transient(line, raw, want);
      n_injected[ERR_X8]++;
      n_ue_injected++;
      return bad;
    endfunction

    // ------------------------------------------------------------------------
    // Commands from the engine
    // ------------------------------------------------------------------------

    // Read and write IDs are separate spaces
    function int id_key(bit is_write, bit [6:0] id);
      return {is_write, id};
    endfunction

    function void command(bit is_write, bit [32:0] addr, bit [6:0] id, cw_t data);
      sched_cmd c = new();
      c.is_write = is_write;
      c.addr     = addr;
      c.line     = chan_line(addr);
      c.id       = id;
      c.t_cmd    = cycle;
      c.x8       = ecc_x8;
      last_cmd_cycle = cycle;
      if (is_write) begin
        n_wr++;
        if (engine_wr <= 0) fail($sformatf("sub %0d write command without a write credit", sub));
        engine_wr--;
        wr_out++;
        if (wr_out > wr_out_most) begin
          wr_out_most       = wr_out;
          wr_out_most_cycle = cycle;
        end
      end else begin
        n_rd++;
        if (engine_rd <= 0) fail($sformatf("sub %0d read command without a read credit", sub));
        engine_rd--;
      end
      if (id_busy.exists(id_key(is_write, id)))
        fail($sformatf("sub %0d %s id %0d reused while its DRAM operation is outstanding", sub,
                       is_write ? "write" : "read", id));
      if (line_busy.exists(c.line))
        fail($sformatf("sub %0d line %h: %s command while a %s is outstanding", sub, c.line,
                       is_write ? "write" : "read",
                       line_busy[c.line].is_write ? "write" : "read"));
      if (id_busy.exists(id_key(!is_write, id))) n_id_shared++;
      id_busy[id_key(is_write, id)] = 1;
      line_busy[c.line] = c;
      if (is_write) begin
        c.data = data;
        model.write_command(c.line, data);
      end else begin
        bit known = model.read_command(c.line);
        c.data = read_data(c.line, known);
      end
      waiting.push_back(c);
    endfunction

    // ------------------------------------------------------------------------
    // One cycle
    // ------------------------------------------------------------------------

    // The fault of a read was chosen under the mode of its command. A fill
    // that meets the other mode must decode to the same line.
    function void fill_mode_check(sched_cmd c);
      int status_then;
      int status_now;
      if (c.x8 == ecc_x8) return;
      if (outcome(c.data, c.x8, status_then) != outcome(c.data, ecc_x8, status_now) ||
          (status_then == DEC_UE) != (status_now == DEC_UE))
        fail($sformatf("sub %0d line %h: read with a fault chosen in %s mode decodes %0d in %s mode, %0d before; set x8_agree",
                       sub, c.line, c.x8 ? "x8" : "x4", status_now, ecc_x8 ? "x8" : "x4",
                       status_then));
    endfunction

    function void step();
      sched_cmd keep[$];

      // Take commands from the queue
      foreach (waiting[i]) begin
        sched_cmd c = waiting[i];
        if (cycle >= c.t_cmd + longint'($urandom_range(0, take_max))) begin
          int lat = c.is_write ? $urandom_range(wr_lat_min, wr_lat_max) :
              $urandom_range(rd_lat_min, rd_lat_max);
          c.t_take = cycle;
          c.t_due  = c.t_cmd + lat - 1;
          if (!c.is_write && due_at.exists(c.line)) begin
            c.t_due = due_at[c.line];
            due_at.delete(c.line);
          end
          if (c.t_due < cycle) c.t_due = cycle;
          if (c.is_write) wr_owed++;
          else rd_owed++;
          flight.push_back(c);
        end else begin
          keep.push_back(c);
        end
      end
      waiting = keep;

      // Completions, in due order. Write completions have no latency bound,
      // so with hold_done_until set they wait until that many writes have
      // been outstanding at once.
      keep.delete();
      foreach (flight[i]) begin
        sched_cmd c = flight[i];
        if (cycle >= c.t_due && !(c.is_write && (hold_done || wr_out_most < hold_done_until))) begin
          if (c.is_write) begin
            model.dram.write(c.line, c.data);
            wr_ret.push_back(c);
          end else begin
            rd_ret.push_back(c);
          end
        end else begin
          keep.push_back(c);
        end
      end
      flight = keep;

      // Returns, one of each per cycle
      o_rd_valid = 0;
      o_wr_done  = 0;
      if (rd_ret.size() > 0) begin
        sched_cmd c = rd_ret.pop_front();
        fill_mode_check(c);
        o_rd_valid = 1;
        o_rd_id    = c.id;
        o_rd_data  = c.data;
        last_rd_line = c.line;
        model.dram_fill(c.line, c.data);
        id_busy.delete(id_key(0, c.id));
        line_busy.delete(c.line);
      end
      if (wr_ret.size() > 0) begin
        sched_cmd c = wr_ret.pop_front();
        wr_done_cycle[c.line] = cycle + 1;
        o_wr_done = 1;
        o_wr_id   = c.id;
        wr_out--;
        id_busy.delete(id_key(1, c.id));
        line_busy.delete(c.line);
      end

      // Credit pulses
      o_rd_credit = 0;
      o_wr_credit = 0;
      if (rd_owed > 0 && (grant_gap == 0 || cycle % (grant_gap + 1) == 0)) begin
        rd_owed--;
        engine_rd++;
        o_rd_credit = 1;
      end
      if (wr_owed > 0 && !hold_wr) begin
        wr_owed--;
        engine_wr++;
        o_wr_credit = 1;
      end
    endfunction
  endclass

  // ==========================================================================
  // Traffic
  // ==========================================================================

  class line_pool;
    bit [39:0] lines[$];

    // n lines spread over the 40-bit space, pipelines mixed
    function void spread(int n, int seed_salt);
      lines.delete();
      for (int i = 0; i < n; i++) begin
        bit [39:0] a = {$urandom(), $urandom()};
        a[5:0] = 0;
        if (a[11:6] == 6'h3f) a[11:6] = 6'h3e;
        lines.push_back(a);
      end
    endfunction

    // n consecutive lines from base
    function void block(bit [39:0] base, int n);
      lines.delete();
      for (int i = 0; i < n; i++) lines.push_back(base + 40'(64 * i));
    endfunction

    // n lines on one pipeline only
    function void one_pipe(bit [39:0] base, int n, int pipe);
      lines.delete();
      for (int i = 0; i < n; i++) lines.push_back(base + 40'(128 * i) + 40'(64 * pipe));
    endfunction

    function bit [39:0] pick();
      return lines[$urandom_range(0, lines.size() - 1)];
    endfunction
  endclass

  class traffic;
    // Knobs
    int id_max = 15;
    int pct_fixed = 10;
    int pct_wrap = 15;
    int pct_full = 20;
    int max_len = 16;
    int pct_long = 3;
    int pct_lock = 5;
    int pct_strobe_all = 40;
    int pct_strobe_none = 2;
    int pct_illegal = 3;
    int pct_fp_special = 25;
    int size_min = 0;
    int size_max = 6;
    int amo_size_max = 4;
    int pct_vec = 0;
    int pct_vec_special = 20;

    // Requesters of random atomics, 0 to src_max. At 0 no number is drawn,
    // which keeps the random streams of the tests before the limits.
    int src_max = 0;
    snd_ref_model model;

    function new(snd_ref_model model);
      this.model = model;
    endfunction

    function line_t rand_line();
      line_t d;
      for (int i = 0; i < 16; i++) d[32*i+:32] = $urandom();
      return d;
    endfunction

    // Burst of any legal shape starting in the given line
    function axi_burst burst(bit is_write, bit [39:0] line_addr);
      axi_burst b = new();
      int       r = $urandom_range(0, 99);
      int       nbytes;
      b.is_write = is_write;
      b.id       = 8'($urandom_range(0, id_max));
      b.lock     = ($urandom_range(0, 99) < pct_lock);
      if (is_write && $urandom_range(0, 99) < pct_full) begin
        b.burst = BURST_INCR;
        b.size  = 6;
        b.addr  = line_addr;
        b.len   = 8'($urandom_range(0, 3));
      end else begin
        b.size = 3'($urandom_range(size_min, size_max));
        nbytes = 1 << b.size;
        if (r < pct_fixed) begin
          b.burst = BURST_FIXED;
          b.len   = 8'($urandom_range(0, 15));
          b.addr  = line_addr + 40'($urandom_range(0, 63));
        end else if (r < pct_fixed + pct_wrap) begin
          int lens[4] = '{1, 3, 7, 15};
          b.burst = BURST_WRAP;
          b.len   = 8'(lens[$urandom_range(0, 3)]);
          b.addr  = line_addr + 40'($urandom_range(0, 63) / nbytes * nbytes);
        end else begin
          int room;
          int cap = ($urandom_range(0, 99) < pct_long) ? 256 : max_len;
          b.burst = BURST_INCR;
          b.addr  = line_addr + 40'($urandom_range(0, 63));
          if ($urandom_range(0, 1)) b.addr = b.addr / nbytes * nbytes;
          room = (4096 - int'(b.addr[11:0] / nbytes * nbytes)) / nbytes;
          if (room > cap) room = cap;
          b.len = 8'($urandom_range(0, room - 1));
        end
      end
      b.plan();
      if (is_write) fill_write(b);
      return b;
    endfunction

    function void fill_write(axi_burst b);
      b.wdata = new[b.beats()];
      b.wstrb = new[b.beats()];
      for (int i = 0; i < b.beats(); i++) begin
        bit [63:0] lanes = b.lane_mask(i);
        int        r = $urandom_range(0, 99);
        b.wdata[i] = rand_line();
        if (r < pct_strobe_none) b.wstrb[i] = '0;
        else if (r < pct_strobe_none + pct_strobe_all) b.wstrb[i] = lanes;
        else b.wstrb[i] = lanes & {$urandom(), $urandom()};
      end
    endfunction

    // Directed bursts
    function axi_burst read_burst(bit [7:0] id, bit [39:0] addr, int len, int size, int btype);
      axi_burst b = new();
      b.is_write = 0;
      b.id       = id;
      b.addr     = addr;
      b.len      = 8'(len);
      b.size     = 3'(size);
      b.burst    = 2'(btype);
      b.plan();
      return b;
    endfunction

    function axi_burst write_burst(bit [7:0] id, bit [39:0] addr, int len, int size, int btype);
      axi_burst b = new();
      b.is_write = 1;
      b.id       = id;
      b.addr     = addr;
      b.len      = 8'(len);
      b.size     = 3'(size);
      b.burst    = 2'(btype);
      b.plan();
      b.wdata = new[b.beats()];
      b.wstrb = new[b.beats()];
      for (int i = 0; i < b.beats(); i++) begin
        b.wdata[i] = rand_line();
        b.wstrb[i] = b.lane_mask(i);
      end
      return b;
    endfunction

    // ------------------------------------------------------------------------
    // Atomics
    // ------------------------------------------------------------------------

    function bit [63:0] fp_special(bit dbl);
      bit [63:0] v32[10] = '{64'h0000_0000, 64'h8000_0000, 64'h7f80_0000, 64'hff80_0000,
                              64'h7fc0_0000, 64'h7f80_0001, 64'hffc1_2345, 64'h0000_0001,
                              64'h8070_0000, 64'h7f7f_ffff};
      bit [63:0] v64[10] = '{64'h0, 64'h8000_0000_0000_0000, 64'h7ff0_0000_0000_0000,
                              64'hfff0_0000_0000_0000, 64'h7ff8_0000_0000_0000,
                              64'h7ff0_0000_0000_0001, 64'hfff8_1234_5678_9abc, 64'h1,
                              64'h800f_ffff_ffff_ffff, 64'h7fef_ffff_ffff_ffff};
      int        i = $urandom_range(0, 9);
      return dbl ? v64[i] : v32[i];
    endfunction

    function bit [63:0] fp_value(bit dbl);
      if ($urandom_range(0, 99) < pct_fp_special) return fp_special(dbl);
      if (dbl) return {1'($urandom_range(0, 1)), 11'($urandom_range(1000, 1080)), $urandom(), 20'($urandom())};
      return {32'd0, 1'($urandom_range(0, 1)), 8'($urandom_range(110, 140)), 23'($urandom())};
    endfunction

    function amo_exp amo(bit [39:0] line_addr);
      amo_exp e = new();
      int     nbytes;
      if (pct_vec > 0 && $urandom_range(0, 99) < pct_vec) return with_src(vector(line_addr));
      e.op   = 4'($urandom_range(0, 10));
      e.size = (e.op == OP_FADD) ? 3'($urandom_range(2, 3)) : 3'($urandom_range(2, amo_size_max));
      nbytes = 1 << e.size;
      e.addr = line_addr + 40'($urandom_range(0, 64 / nbytes - 1) * nbytes);
      e.operand0 = {$urandom(), $urandom(), $urandom(), $urandom()};
      e.operand1 = {$urandom(), $urandom(), $urandom(), $urandom()};
      if (e.op == OP_FADD) e.operand0 = {64'd0, fp_value(e.size == 3)};
      if (e.op == OP_CAS && $urandom_range(0, 1)) begin
        lval_t v = model.get(line_addr[39:6]).current();
        e.operand0 = 128'(v.data >> (8 * int'(e.addr[5:0])));
      end
      if ($urandom_range(0, 99) < pct_illegal) begin
        case ($urandom_range(0, 3))
          0: e.op = 4'($urandom_range(11, 15));
          1: e.size = 3'($urandom_range(0, 1));
          2: e.size = 3'($urandom_range(5, 7));
          default: begin
            if (e.size == 2) e.addr[1:0] = 2'($urandom_range(1, 3));
            else e.addr[0] = 1;
          end
        endcase
      end
      return with_src(e);
    endfunction

    function amo_exp with_src(amo_exp e);
      if (src_max > 0) e.src = 8'($urandom_range(0, src_max));
      return e;
    endfunction

    // ------------------------------------------------------------------------
    // Vector reduce atomics
    // ------------------------------------------------------------------------

    // Lane values: zeros, infinities, NaNs of both signs with payloads,
    // subnormals, the largest normal and ordinary values near 1.0
    function bit [31:0] lane_value(bit bf16);
      bit [31:0] v32[12] = '{32'h0000_0000, 32'h8000_0000, 32'h7f80_0000, 32'hff80_0000,
                              32'h7fc0_0000, 32'h7f80_0001, 32'hffc1_2345, 32'h0000_0001,
                              32'h807f_ffff, 32'h7f7f_ffff, 32'hffff_ffff, 32'h0080_0000};
      bit [15:0] v16[12] = '{16'h0000, 16'h8000, 16'h7f80, 16'hff80, 16'h7fc0, 16'h7f81, 16'hffc5,
                              16'h0001, 16'h807f, 16'h7f7f, 16'hffff, 16'h0080};
      if ($urandom_range(0, 99) < pct_vec_special) return bf16 ? 32'(v16[$urandom_range(0, 11)]) :
          v32[$urandom_range(0, 11)];
      if (bf16) return 32'({1'($urandom_range(0, 1)), 8'($urandom_range(110, 140)), 7'($urandom())});
      return {1'($urandom_range(0, 1)), 8'($urandom_range(110, 140)), 23'($urandom())};
    endfunction

    function line_t vector_value(bit bf16);
      line_t d;
      if (bf16) for (int i = 0; i < 32; i++) d[16*i+:16] = 16'(lane_value(1));
      else for (int i = 0; i < 16; i++) d[32*i+:32] = lane_value(0);
      return d;
    endfunction

    function amo_exp vector_directed(bit [3:0] op, bit [39:0] addr, line_t operand,
                                     bit [2:0] size = SIZE_LINE);
      amo_exp e = new();
      e.op       = op;
      e.size     = size;
      e.addr     = addr;
      e.operand0 = operand[127:0];
      e.operand1 = operand[255:128];
      e.operand2 = operand[383:256];
      e.operand3 = operand[511:384];
      return e;
    endfunction

    function amo_exp vector(bit [39:0] line_addr);
      bit [3:0] op = $urandom_range(0, 1) ? OP_VFADDBF16 : OP_VFADD32;
      amo_exp   e = vector_directed(op, line_addr, vector_value(op == OP_VFADDBF16));
      if ($urandom_range(0, 99) < pct_illegal) begin
        case ($urandom_range(0, 2))
          0: e.size = 3'($urandom_range(0, 1) ? $urandom_range(0, 5) : 7);
          1: e.op = 4'($urandom_range(0, 10));
          default: e.addr[5:0] = 6'($urandom_range(1, 63));
        endcase
      end
      return e;
    endfunction

    function amo_exp amo_directed(bit [3:0] op, bit [2:0] size, bit [39:0] addr, bit [127:0] o0,
                                  bit [127:0] o1);
      amo_exp e = new();
      e.op       = op;
      e.size     = size;
      e.addr     = addr;
      e.operand0 = o0;
      e.operand1 = o1;
      return e;
    endfunction
  endclass

endpackage
