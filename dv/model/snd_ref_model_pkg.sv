// ============================================================================
// snd_ref_model_pkg.sv : transaction-level reference model of the engine
// ============================================================================

package snd_ref_model_pkg;

  import snd_ecc_model_pkg::*;

  import "DPI-C" function int unsigned snd_fp_add32(input int unsigned a, input int unsigned b);
  import "DPI-C" function longint unsigned snd_fp_add64(input longint unsigned a,
                                                        input longint unsigned b);

  // ==========================================================================
  // Encodings
  // ==========================================================================

  localparam int KIND_READ = 0;
  localparam int KIND_PWRITE = 1;
  localparam int KIND_FWRITE = 2;
  localparam int KIND_AMO = 3;
  localparam int KIND_SCRUB = 4;

  localparam bit [3:0] OP_SWAP = 0;
  localparam bit [3:0] OP_ADD = 1;
  localparam bit [3:0] OP_AND = 2;
  localparam bit [3:0] OP_OR = 3;
  localparam bit [3:0] OP_XOR = 4;
  localparam bit [3:0] OP_MIN = 5;
  localparam bit [3:0] OP_MAX = 6;
  localparam bit [3:0] OP_MINU = 7;
  localparam bit [3:0] OP_MAXU = 8;
  localparam bit [3:0] OP_CAS = 9;
  localparam bit [3:0] OP_FADD = 10;
  localparam bit [3:0] OP_VFADD32 = 11;
  localparam bit [3:0] OP_VFADDBF16 = 12;

  localparam bit [2:0] SIZE_LINE = 6;

  localparam bit [1:0] ST_OKAY = 0;
  localparam bit [1:0] ST_POISON = 1;
  localparam bit [1:0] ST_SLVERR = 2;
  localparam bit [1:0] ST_DECERR = 3;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;

  localparam bit [1:0] BURST_FIXED = 0;
  localparam bit [1:0] BURST_INCR = 1;
  localparam bit [1:0] BURST_WRAP = 2;

  typedef struct packed {
    bit    poison;
    line_t data;
  } lval_t;

  // ==========================================================================
  // Run state shared by the testbench
  // ==========================================================================

  longint cycle = 0;
  int     errors = 0;
  int     error_prints = 0;
  bit     verbose = 0;

  // Mode registers as last written by the testbench
  bit     mode_strict = 0;
  bit     mode_ue_error = 0;
  bit     mode_demand_scrub = 1;
  longint ue_mode_changed_at = -1;
  bit     mark_valid[2] = '{0, 0};
  int     mark_dev[2] = '{0, 0};

  // MODE.ECC_X8 as last written, and the setting before the last change.
  // A fill near a change may be decoded under either.
  bit     ecc_x8 = 0;
  bit     ecc_x8_alt = 0;
  longint ecc_x8_changed_at = -1000;

  function automatic void fail(string msg);
    errors++;
    if (error_prints < 40) begin
      $display("ERROR @%0d: %s", cycle, msg);
      error_prints++;
    end else if (error_prints == 40) begin
      $display("ERROR: further errors not printed");
      error_prints++;
    end
  endfunction

  function automatic void note(string msg);
    if (verbose) $display("[%0d] %s", cycle, msg);
  endfunction

  function automatic bit mark_on(int sub);
    return mark_valid[sub] && mark_dev[sub] <= 9;
  endfunction

  // A codeword as the engine decodes it now in subchannel sub
  function automatic void decode_now(cw_t cw, int sub, output int status, output line_t data,
                                     output int device, output bit marked);
    decode_mode(cw, ecc_x8, mark_on(sub), mark_dev[sub], status, data, device, marked);
  endfunction

  // ==========================================================================
  // Atomic semantics
  // ==========================================================================

  function automatic bit is_vector_op(bit [3:0] op);
    return op == OP_VFADD32 || op == OP_VFADDBF16;
  endfunction

  function automatic bit amo_legal(bit [3:0] op, bit [2:0] size, bit [39:0] addr);
    if (is_vector_op(op) || size == SIZE_LINE) return is_vector_op(op) && size == SIZE_LINE && addr[5:0] == 0;
    if (op > OP_FADD) return 0;
    if (size < 2 || size > 4) return 0;
    if (op == OP_FADD && size == 4) return 0;
    if ((addr & ((40'd1 << size) - 1)) != 0) return 0;
    return 1;
  endfunction

  function automatic bit [127:0] size_mask(bit [2:0] size);
    int nbytes = 1 << size;
    return (nbytes >= 16) ? '1 : ((128'd1 << (8 * nbytes)) - 1);
  endfunction

  function automatic void amo_execute(bit [3:0] op, bit [2:0] size, bit [127:0] old,
                                      bit [127:0] operand0, bit [127:0] operand1,
                                      output bit [127:0] result, output bit write);
    bit [127:0] mask = size_mask(size);
    bit [127:0] sign = (mask >> 1) + 1;
    bit [127:0] a = old & mask;
    bit [127:0] b = operand0 & mask;
    write  = 1;
    result = a;
    case (op)
      OP_SWAP: result = b;
      OP_ADD:  result = (a + b) & mask;
      OP_AND:  result = a & b;
      OP_OR:   result = a | b;
      OP_XOR:  result = a ^ b;
      OP_MIN:  result = ((a ^ sign) < (b ^ sign)) ? a : b;
      OP_MAX:  result = ((a ^ sign) > (b ^ sign)) ? a : b;
      OP_MINU: result = (a < b) ? a : b;
      OP_MAXU: result = (a > b) ? a : b;
      OP_CAS: begin
        if (a == b) result = operand1 & mask;
        else write = 0;
      end
      OP_FADD: begin
        if (size == 2) result = {96'd0, snd_fp_add32(a[31:0], b[31:0])};
        else result = {64'd0, snd_fp_add64(a[63:0], b[63:0])};
      end
      default: write = 0;
    endcase
  endfunction

  // ==========================================================================
  // Vector lanes
  // ==========================================================================

  // Lanes of binary32 and bfloat16 share the exponent field, so one adder
  // serves both with the fraction width as a parameter. The sum is formed
  // exactly in a wide integer and rounded once.
  localparam int LANE_EXP_BIAS = 127;
  localparam int LANE_EXP_MAX = 255;
  localparam int LANE_SUM_W = 288;

  localparam bit [31:0] QNAN_FP32 = 32'h7fc0_0000;
  localparam bit [15:0] QNAN_BF16 = 16'h7fc0;

  // Lane classes seen by vector ops, for the cover points
  localparam int VCOV_QNAN32 = 0;
  localparam int VCOV_SNAN32 = 1;
  localparam int VCOV_NEGNAN32 = 2;
  localparam int VCOV_QNAN16 = 3;
  localparam int VCOV_SNAN16 = 4;
  localparam int VCOV_NEGNAN16 = 5;
  localparam int VCOV_SUB16 = 6;
  localparam int VCOV_CLASSES = 7;

  int vec_cov_count[VCOV_CLASSES] = '{default: 0};

  function automatic bit [31:0] lane_add(bit [31:0] a, bit [31:0] b, bit bf16);
    int                    frac_w = bf16 ? 7 : 23;
    int                    width = frac_w + 9;
    bit [31:0]             nan = bf16 ? 32'(QNAN_BF16) : QNAN_FP32;
    bit                    sign_a = a[width-1];
    bit                    sign_b = b[width-1];
    int                    exp_a = int'((a >> frac_w) & 32'hff);
    int                    exp_b = int'((b >> frac_w) & 32'hff);
    bit [31:0]             frac_a = a & ((32'd1 << frac_w) - 1);
    bit [31:0]             frac_b = b & ((32'd1 << frac_w) - 1);
    int                    scale_a;
    int                    scale_b;
    int                    scale;
    bit [LANE_SUM_W-1:0]   mag_a;
    bit [LANE_SUM_W-1:0]   mag_b;
    bit [LANE_SUM_W-1:0]   sum;
    bit                    sign;
    int                    top;
    int                    exp_r;
    int                    drop;
    bit [LANE_SUM_W-1:0]   kept;
    bit [LANE_SUM_W-1:0]   rest;
    bit [LANE_SUM_W-1:0]   half;

    // NaN operands, infinities
    if ((exp_a == LANE_EXP_MAX && frac_a != 0) || (exp_b == LANE_EXP_MAX && frac_b != 0)) return nan;
    if (exp_a == LANE_EXP_MAX && exp_b == LANE_EXP_MAX) return (sign_a == sign_b) ? a : nan;
    if (exp_a == LANE_EXP_MAX) return a;
    if (exp_b == LANE_EXP_MAX) return b;

    // Significands on a common scale, in units of the smaller exponent
    scale_a = (exp_a == 0) ? 1 : exp_a;
    scale_b = (exp_b == 0) ? 1 : exp_b;
    scale   = (scale_a < scale_b) ? scale_a : scale_b;
    mag_a   = LANE_SUM_W'((exp_a == 0) ? frac_a : (frac_a | (32'd1 << frac_w))) << (scale_a - scale);
    mag_b   = LANE_SUM_W'((exp_b == 0) ? frac_b : (frac_b | (32'd1 << frac_w))) << (scale_b - scale);

    // Exact sum, sign and magnitude
    if (sign_a == sign_b) begin
      sum  = mag_a + mag_b;
      sign = sign_a;
    end else if (mag_a >= mag_b) begin
      sum  = mag_a - mag_b;
      sign = sign_a;
    end else begin
      sum  = mag_b - mag_a;
      sign = sign_b;
    end
    if (sum == 0) return (sign_a && sign_b) ? (32'd1 << (width - 1)) : 32'd0;

    // Leading one
    top = LANE_SUM_W - 1;
    while (!sum[top]) top--;
    exp_r = top + scale - frac_w;

    // Subnormal or exact normal results need no rounding, because every
    // operand lies on the grid of the smallest exponent
    if (top <= frac_w) begin
      if (exp_r < 1) return (32'(sign) << (width - 1)) | 32'(sum << (scale - 1));
      return (32'(sign) << (width - 1)) | (32'(exp_r) << frac_w) |
          (32'(sum << (frac_w - top)) & ((32'd1 << frac_w) - 1));
    end

    // Round to nearest, ties to even
    drop = top - frac_w;
    kept = sum >> drop;
    rest = sum & ((LANE_SUM_W'(1) << drop) - 1);
    half = LANE_SUM_W'(1) << (drop - 1);
    if (rest > half || (rest == half && kept[0])) kept = kept + 1;
    if (kept[frac_w+1]) begin
      kept  = kept >> 1;
      exp_r = exp_r + 1;
    end
    if (exp_r >= LANE_EXP_MAX) return (32'(sign) << (width - 1)) | (32'hff << frac_w);
    return (32'(sign) << (width - 1)) | (32'(exp_r) << frac_w) | (32'(kept) & ((32'd1 << frac_w) - 1));
  endfunction

  function automatic void lane_cover(bit [31:0] old, bit [31:0] operand, bit [31:0] result,
                                     bit bf16);
    int        frac_w = bf16 ? 7 : 23;
    int        base = bf16 ? VCOV_QNAN16 : VCOV_QNAN32;
    bit [31:0] exp_of = (old >> frac_w) & 32'hff;
    bit [31:0] frac_of = old & ((32'd1 << frac_w) - 1);
    if (exp_of == 32'hff && frac_of != 0) begin
      if (old[frac_w+8]) vec_cov_count[base+2]++;
      else if (frac_of[frac_w-1]) vec_cov_count[base]++;
      else vec_cov_count[base+1]++;
    end
    if (bf16) begin
      if ((old[14:7] == 0 && old[6:0] != 0) || (operand[14:7] == 0 && operand[6:0] != 0) ||
          (result[14:7] == 0 && result[6:0] != 0))
        vec_cov_count[VCOV_SUB16]++;
    end
  endfunction

  // The whole line plus the operand, lane by lane
  function automatic line_t vector_add(line_t old, line_t operand, bit [3:0] op, bit count);
    line_t r;
    if (op == OP_VFADDBF16) begin
      for (int i = 0; i < 32; i++) begin
        r[16*i+:16] = 16'(lane_add(32'(old[16*i+:16]), 32'(operand[16*i+:16]), 1));
        if (count) lane_cover(32'(old[16*i+:16]), 32'(operand[16*i+:16]), 32'(r[16*i+:16]), 1);
      end
    end else begin
      for (int i = 0; i < 16; i++) begin
        r[32*i+:32] = lane_add(old[32*i+:32], operand[32*i+:32], 0);
        if (count) lane_cover(old[32*i+:32], operand[32*i+:32], r[32*i+:32], 0);
      end
    end
    return r;
  endfunction

  // ==========================================================================
  // Expectations
  // ==========================================================================

  class amo_exp;
    bit [9:0]   tag;
    bit [3:0]   op;
    bit [2:0]   size;
    bit [39:0]  addr;
    bit [127:0] operand0;
    bit [127:0] operand1;
    bit [127:0] operand2;
    bit [127:0] operand3;
    bit         tag_set;
    bit         legal;
    longint     t_shown;
    bit         resolved;
    bit         checked;
    bit [127:0] exp_data;
    bit         exp_poison;
    int         pipe;
    longint     t_req;
    longint     t_acc;
    longint     t_rsp;

    // Requester, and the admission of the request at the port
    bit [7:0]   src;
    int         adm_class;
    bit         admitted;
    bit         counted;
    bit         fenced;
    bit         held;
    longint     t_admit;

    function line_t vector_operand();
      return {operand3, operand2, operand1, operand0};
    endfunction
  endclass

  class axi_burst;
    bit        is_write;
    bit [7:0]  id;
    bit [39:0] addr;
    bit [7:0]  len;
    bit [2:0]  size;
    bit [1:0]  burst;
    bit        lock;
    // per beat
    bit [39:0] beat_addr[];
    int        lo[];
    int        hi[];
    line_t     wdata[];
    bit [63:0] wstrb[];
    bit        resolved[];
    line_t     exp_data[];
    bit        exp_poison[];
    bit        alt_valid[];
    line_t     alt_data[];
    bit        alt_poison[];
    // progress
    int        w_sent;
    int        acc_count;
    int        rsp_count;
    longint    t_addr;
    longint    t_first_acc;
    longint    t_done;

    function int beats();
      return int'(len) + 1;
    endfunction

    // Beat addresses and active lanes of an AXI4 burst on a 64-byte bus
    function void plan();
      int        n = beats();
      int        nbytes = 1 << size;
      bit [39:0] aligned = (addr / nbytes) * nbytes;
      bit [39:0] wrap_size = 40'(nbytes * n);
      bit [39:0] wrap_lo = (addr / wrap_size) * wrap_size;
      beat_addr  = new[n];
      lo         = new[n];
      hi         = new[n];
      resolved   = new[n];
      exp_data   = new[n];
      exp_poison = new[n];
      alt_valid  = new[n];
      alt_data   = new[n];
      alt_poison = new[n];
      if (!is_write) begin
        wdata = new[n];
        wstrb = new[n];
      end
      for (int i = 0; i < n; i++) begin
        bit [39:0] a;
        bit [39:0] a_aligned;
        case (burst)
          BURST_FIXED: a = addr;
          BURST_WRAP: begin
            a = addr + 40'(i * nbytes);
            if (a >= wrap_lo + wrap_size) a = a - wrap_size;
          end
          default: a = (i == 0) ? addr : aligned + 40'(i * nbytes);
        endcase
        a_aligned    = (a / nbytes) * nbytes;
        beat_addr[i] = a;
        lo[i]        = int'(a[5:0]);
        hi[i]        = int'(a_aligned[5:0]) + nbytes - 1;
      end
    endfunction

    function bit [63:0] lane_mask(int i);
      bit [63:0] m = '0;
      for (int b = lo[i]; b <= hi[i]; b++) m[b] = 1;
      return m;
    endfunction

    function bit [33:0] beat_line(int i);
      return beat_addr[i][39:6];
    endfunction

    function string describe();
      return $sformatf("%s id %0h addr %h len %0d size %0d burst %0d", is_write ? "AW" : "AR", id,
                       addr, len, size, burst);
    endfunction
  endclass

  class beat_ref;
    axi_burst burst;
    int       index;
  endclass

  class req_rec;
    int         kind;
    int         pipe;
    amo_exp     amo;
    axi_burst   burst;
    int         index;
    line_t      wdata;
    bit [63:0]  wstrb;
    longint     t_acc;
  endclass

  class line_rec;
    bit [33:0] line;
    lval_t     anchor;
    lval_t     vals[$];
    req_rec    reqs[$];
    bit        clean_anchor;
    int        write_cmds;
    int        read_cmds;
    int        served_reads;
    longint    last_dram_cycle;

    // A DRAM copy lost to a fault while the cache may still hold the line
    bit        lost;
    bit        raw_based;
    lval_t     kept;
    lval_t     lost_raw;
    longint    start_prev = -1;
    longint    start_last = -1;
    longint    last_acc = -1;

    function lval_t current();
      return (vals.size() > 0) ? vals[$] : anchor;
    endfunction

    function bit tracked();
      return lost || raw_based;
    endfunction

    // A residency starts with a read command or a served read
    function void start(longint at);
      start_prev = start_last;
      start_last = at;
    endfunction
  endclass

  // ==========================================================================
  // DRAM image, kept as codewords
  // ==========================================================================

  class dram_model;
    cw_t mem[bit [33:0]];
    bit  corrupt[bit [33:0]];

    // Word w of a line never written
    function line_t pattern(bit [33:0] line);
      line_t d;
      for (int w = 0; w < 8; w++) begin
        bit [31:0] h = 32'(line) * 32'h9e37_79b1 ^ 32'(w * 32'h0101_0101);
        d[64*w+:64] = {h, 6'(w), line[33:32], 24'(line[31:0])};
      end
      return d;
    endfunction

    function cw_t read(bit [33:0] line);
      if (mem.exists(line)) return mem[line];
      return encode(pattern(line), 0);
    endfunction

    function void write(bit [33:0] line, cw_t cw);
      mem[line] = cw;
      if (corrupt.exists(line)) corrupt.delete(line);
    endfunction

    function bit is_corrupt(bit [33:0] line);
      return corrupt.exists(line);
    endfunction

    // The line as a fill of it would deliver
    function lval_t value(bit [33:0] line);
      int    status;
      int    device;
      bit    marked;
      line_t data;
      lval_t v;
      int    sub = line[0];
      decode_now(read(line), sub, status, data, device, marked);
      v.data   = data;
      v.poison = (status == DEC_UE || status == DEC_POISON);
      return v;
    endfunction
  endclass

  // ==========================================================================
  // Reference model
  // ==========================================================================

  class snd_ref_model;
    dram_model dram;
    line_rec   lines[bit [33:0]];
    lval_t     transient_good[bit [33:0]];

    // Per pipeline, in source order
    beat_ref   exp_rd0[$];
    beat_ref   exp_rd1[$];
    beat_ref   exp_wr0[$];
    beat_ref   exp_wr1[$];
    amo_exp    exp_amo0[$];
    amo_exp    exp_amo1[$];

    // Responses outstanding
    amo_exp    amo_out[int];
    axi_burst  r_out[int][$];
    axi_burst  b_out[$];

    // Counts
    int        n_acc[5];
    int        n_amo_rsp;
    int        n_r_beats;
    int        n_b;
    int        n_wb;
    int        n_ue_fills;
    int        n_scrub;
    int        n_served;
    int        n_lost;
    int        n_lost_served;
    int        n_lost_fills;
    int        n_repairs;
    int        n_alternatives;
    int        n_alternatives_taken;
    int        n_fenced_rsp;
    int        n_acc_class_passed;
    int        n_vec_acc[2];
    int        n_vec_rsp[2];
    longint    last_progress;

    // Vector ops by what they met, for picking seeds
    int        n_vec_total;
    int        n_vec_poison;
    int        n_vec_illegal;
    int        n_vec_behind_pwrite;
    int        n_vec_behind_fadd;
    int        n_vec_behind_vec;

    function new();
      dram = new();
    endfunction

    function line_rec get(bit [33:0] line);
      if (!lines.exists(line)) begin
        line_rec r = new();
        r.line         = line;
        r.anchor       = dram.value(line);
        r.clean_anchor = 1;
        lines[line]    = r;
      end
      return lines[line];
    endfunction

    // ------------------------------------------------------------------------
    // Request application
    // ------------------------------------------------------------------------

    function lval_t apply(req_rec r, lval_t v, bit replay);
      case (r.kind)
        KIND_READ: begin
          if (replay && r.burst.resolved[r.index] && r.burst.rsp_count > r.index &&
              (r.burst.exp_data[r.index] != v.data || r.burst.exp_poison[r.index] != v.poison))
            fail($sformatf("read beat answered before its fill was decided: %s beat %0d",
                           r.burst.describe(), r.index));
          r.burst.exp_data[r.index]   = v.data;
          r.burst.exp_poison[r.index] = v.poison;
          r.burst.resolved[r.index]   = 1;
        end
        KIND_PWRITE: begin
          for (int b = 0; b < 64; b++) if (r.wstrb[b]) v.data[8*b+:8] = r.wdata[8*b+:8];
        end
        KIND_FWRITE: begin
          v.data   = r.wdata;
          v.poison = 0;
        end
        KIND_AMO: begin
          if (is_vector_op(r.amo.op)) v = apply_vector(r.amo, v, replay);
          else v = apply_scalar(r.amo, v, replay);
        end
        default: ;
      endcase
      return v;
    endfunction

    function lval_t apply_scalar(amo_exp e, lval_t v, bit replay);
      int         off = int'(e.addr[5:0]);
      bit [127:0] mask = size_mask(e.size);
      bit [127:0] old = 128'(v.data >> (8 * off)) & mask;
      bit [127:0] result;
      bit         write;
      if (replay && e.checked && (e.exp_data != old || e.exp_poison != v.poison))
        fail($sformatf("atomic tag %0h answered before its fill was decided", e.tag));
      e.exp_data   = old;
      e.exp_poison = v.poison;
      e.resolved   = 1;
      if (!v.poison) begin
        amo_execute(e.op, e.size, old, e.operand0, e.operand1, result, write);
        if (write) begin
          for (int b = 0; b < (1 << e.size); b++) v.data[8*(off+b)+:8] = result[8*b+:8];
        end
      end
      return v;
    endfunction

    // A vector op answers 0 and, on a poisoned line, leaves every lane
    function lval_t apply_vector(amo_exp e, lval_t v, bit replay);
      if (replay && e.checked && e.exp_poison != v.poison)
        fail($sformatf("vector op tag %0h answered before its fill was decided", e.tag));
      e.exp_data   = 0;
      e.exp_poison = v.poison;
      e.resolved   = 1;
      if (!v.poison) v.data = vector_add(v.data, e.vector_operand(), e.op, !replay);
      return v;
    endfunction

    function void record(bit [33:0] line, req_rec r);
      line_rec lr = get(line);
      lval_t   v = apply(r, lr.current(), 0);
      if (r.kind == KIND_AMO && is_vector_op(r.amo.op)) count_vector(lr);
      lr.reqs.push_back(r);
      lr.vals.push_back(v);
      lr.last_acc   = cycle;
      last_progress = cycle;
    endfunction

    // The request of the line accepted just before a vector op
    function void count_vector(line_rec lr);
      req_rec prev;
      n_vec_total++;
      if (lr.reqs.size() == 0) return;
      prev = lr.reqs[$];
      if (prev.kind == KIND_PWRITE) n_vec_behind_pwrite++;
      else if (prev.kind == KIND_AMO && prev.amo.op == OP_FADD) n_vec_behind_fadd++;
      else if (prev.kind == KIND_AMO && is_vector_op(prev.amo.op)) n_vec_behind_vec++;
    endfunction

    // ------------------------------------------------------------------------
    // Tracker accept interface
    // ------------------------------------------------------------------------

    function void accept(int pipe, int kind, bit [33:0] line, bit [5:0] offset, bit [3:0] op,
                         bit [2:0] size, bit [9:0] ref_tag, bit [127:0] operand0,
                         bit [127:0] operand1, bit [127:0] operand2, bit [127:0] operand3,
                         line_t wdata, bit [63:0] wstrb, bit [7:0] src = 0,
                         bit [1:0] cls = 0);
      req_rec r = new();
      r.kind  = kind;
      r.pipe  = pipe;
      r.t_acc = cycle;
      if (kind <= KIND_SCRUB) n_acc[kind]++;
      note($sformatf("acc pipe %0d kind %0d line %h tag %h", pipe, kind, line, ref_tag));
      if (line[0] != pipe[0])
        fail($sformatf("pipe %0d accepted line %h of the other subchannel", pipe, line));
      case (kind)
        KIND_READ: begin
          beat_ref br;
          if (pipe == 0 ? exp_rd0.size() == 0 : exp_rd1.size() == 0) begin
            fail($sformatf("pipe %0d accepted a read of line %h that no AR asked for", pipe,
                           line));
            return;
          end
          br = (pipe == 0) ? exp_rd0.pop_front() : exp_rd1.pop_front();
          r.burst = br.burst;
          r.index = br.index;
          if (br.burst.beat_line(br.index) != line)
            fail($sformatf("pipe %0d read out of AR order: line %h, expected %s beat %0d line %h",
                           pipe, line, br.burst.describe(), br.index,
                           br.burst.beat_line(br.index)));
          line = br.burst.beat_line(br.index);
          if (br.burst.acc_count == 0) br.burst.t_first_acc = cycle;
          br.burst.acc_count++;
        end
        KIND_PWRITE, KIND_FWRITE: begin
          beat_ref br;
          if (pipe == 0 ? exp_wr0.size() == 0 : exp_wr1.size() == 0) begin
            fail($sformatf("pipe %0d accepted a write of line %h that no AW asked for", pipe,
                           line));
            return;
          end
          br = (pipe == 0) ? exp_wr0.pop_front() : exp_wr1.pop_front();
          r.burst = br.burst;
          r.index = br.index;
          r.wdata = br.burst.wdata[br.index];
          r.wstrb = br.burst.wstrb[br.index];
          if (br.burst.beat_line(br.index) != line)
            fail($sformatf("pipe %0d write out of AW order: line %h, expected %s beat %0d line %h",
                           pipe, line, br.burst.describe(), br.index,
                           br.burst.beat_line(br.index)));
          if (wstrb != r.wstrb)
            fail($sformatf("write strobes differ on %s beat %0d: %h, expected %h",
                           br.burst.describe(), br.index, wstrb, r.wstrb));
          for (int b = 0; b < 64; b++) begin
            if (r.wstrb[b] && wdata[8*b+:8] != r.wdata[8*b+:8]) begin
              fail($sformatf("write data differs on %s beat %0d byte %0d", br.burst.describe(),
                             br.index, b));
              break;
            end
          end
          if ((kind == KIND_FWRITE) != (r.wstrb == '1))
            fail($sformatf("write kind %0d for strobes %h on %s beat %0d", kind, r.wstrb,
                           br.burst.describe(), br.index));
          r.kind = (r.wstrb == '1) ? KIND_FWRITE : KIND_PWRITE;
          line   = br.burst.beat_line(br.index);
          if (br.burst.acc_count == 0) br.burst.t_first_acc = cycle;
          br.burst.acc_count++;
        end
        KIND_AMO: begin
          amo_exp e;
          int     at = -1;
          if (pipe == 0) begin
            foreach (exp_amo0[i]) if (exp_amo0[i].tag == ref_tag) begin
              at = i;
              break;
            end
          end else begin
            foreach (exp_amo1[i]) if (exp_amo1[i].tag == ref_tag) begin
              at = i;
              break;
            end
          end
          if (at < 0) begin
            fail($sformatf("pipe %0d accepted an atomic (tag %h) that was not admitted for it", pipe,
                           ref_tag));
            return;
          end
          e = (pipe == 0) ? exp_amo0[at] : exp_amo1[at];

          // Each class, and so each requester, keeps its admission order
          for (int i = 0; i < at; i++) begin
            amo_exp ahead = (pipe == 0) ? exp_amo0[i] : exp_amo1[i];
            if (ahead.adm_class == e.adm_class || ahead.src == e.src) begin
              fail($sformatf({"pipe %0d atomic tag %h of requester %0d class %0d accepted ahead of ",
                              "tag %h of requester %0d class %0d, admitted before it"}, pipe, e.tag,
                             e.src, e.adm_class, ahead.tag, ahead.src, ahead.adm_class));
              break;
            end
          end
          if (pipe == 0) exp_amo0.delete(at);
          else exp_amo1.delete(at);
          if (at > 0) n_acc_class_passed++;
          r.amo = e;
          if (e.op != op || e.size != size || e.addr[5:0] != offset || e.addr[39:6] != line)
            fail($sformatf({"pipe %0d atomic tag %h altered: op %0d size %0d line %h offset %0d, ",
                            "expected op %0d size %0d addr %h"}, pipe, ref_tag, op, size, line,
                           offset, e.op, e.size, e.addr));
          if (src != e.src || int'(cls) != e.adm_class)
            fail($sformatf("pipe %0d atomic tag %h accepted as requester %0d class %0d, admitted as requester %0d class %0d",
                           pipe, ref_tag, src, cls, e.src, e.adm_class));
          if (is_vector_op(e.op)) begin
            if ({operand3, operand2, operand1, operand0} != e.vector_operand())
              fail($sformatf("vector op tag %h operand altered at the tracker", e.tag));
          end else if ((operand0 & size_mask(size)) != (e.operand0 & size_mask(e.size)) ||
              (e.op == OP_CAS && (operand1 & size_mask(size)) != (e.operand1 & size_mask(e.size))))
            fail($sformatf("atomic tag %h operands altered at the tracker", e.tag));
          e.t_acc = cycle;
          line    = e.addr[39:6];
          if (is_vector_op(e.op)) n_vec_acc[pipe]++;
        end
        KIND_SCRUB: begin
          n_scrub++;
        end
        default: begin
          fail($sformatf("pipe %0d accepted unknown kind %0d", pipe, kind));
          return;
        end
      endcase
      record(line, r);
    endfunction

    // ------------------------------------------------------------------------
    // DRAM commands
    // ------------------------------------------------------------------------

    // Returns whether the fill's epoch starts exactly at the anchor
    function bit read_command(bit [33:0] line);
      line_rec lr = get(line);
      bit      clean = lr.clean_anchor;
      lr.clean_anchor = 0;
      lr.read_cmds++;
      lr.start(cycle);
      note($sformatf("read command line %h", line));
      lr.last_dram_cycle = cycle;
      return clean;
    endfunction

    // A read served by the retained line cache starts a residency with no
    // read command. The next DRAM read then no longer starts at the anchor,
    // so no uncorrectable error is injected into it.
    function void read_served(bit [33:0] line);
      line_rec lr = get(line);
      lr.clean_anchor = 0;
      lr.served_reads++;
      lr.start(cycle);
      n_served++;
      last_progress = cycle;
      note($sformatf("served read line %h", line));

      // The cache holds what the engine last wrote or retained, whatever
      // fault the DRAM copy took since
      if (lr.lost) n_lost_served++;
      if (lr.raw_based) rebase(lr, lr.kept);
    endfunction

    // ------------------------------------------------------------------------
    // DRAM copies lost to faults
    // ------------------------------------------------------------------------

    // The DRAM copy of a line now decodes as raw, uncorrectable, while the
    // cache may still hold the line as the engine last wrote or retained it.
    // Called before the residency of the read that finds the fault, if any,
    // is replayed on raw.
    function void dram_lost(bit [33:0] line, lval_t raw);
      line_rec lr = get(line);
      if (!lr.tracked()) lr.kept = lr.anchor;
      lr.lost     = 1;
      lr.lost_raw = raw;
      n_lost++;
      note($sformatf("DRAM copy of line %h lost, kept poison %0d", line, lr.kept.poison));
    endfunction

    // A fault put into the DRAM copy by the read that finds it, whose
    // residency is known to start at the anchor
    function void fault_on_read(bit [33:0] line, lval_t raw);
      dram_lost(line, raw);
      fill_ue(line, raw);
      lines[line].raw_based = 1;
    endfunction

    // A read data return of a tracked line. The residency it starts takes
    // the fault's raw data until a repair of it is seen, or the line as the
    // engine last wrote it once the DRAM copy is written again.
    function void dram_fill(bit [33:0] line, cw_t cw);
      line_rec lr;
      int      status;
      int      device;
      bit      marked;
      lval_t   raw;
      if (!lines.exists(line)) return;
      lr = lines[line];
      if (!lr.tracked()) return;
      decode_now(cw, line[0], status, raw.data, device, marked);
      raw.poison = (status == DEC_UE || status == DEC_POISON);
      if (lr.lost) begin
        n_lost_fills++;
        if (!lr.raw_based) begin
          rebase(lr, raw);
          lr.raw_based = 1;
        end
      end else begin
        rebase(lr, lr.kept);
      end
    endfunction

    // Requests of the residency that has just started are applied again on
    // its first value. A request accepted before the previous residency
    // started, or a read or atomic already answered, belongs to an earlier
    // residency. Such residencies ended clean, so those requests wrote
    // nothing and keep what they were answered with.
    function void rebase(line_rec lr, lval_t base, bit alternatives = 1);
      lval_t v = base;
      lr.anchor = base;
      for (int i = 0; i < lr.reqs.size(); i++) begin
        req_rec r = lr.reqs[i];
        if (!earlier_residency(lr, r)) begin
          if (alternatives && r.kind == KIND_READ && r.t_acc <= lr.start_last) keep_alternative(r);
          v = apply(r, v, 1);
        end
        lr.vals[i] = v;
      end
      lr.raw_based = 0;
      note($sformatf("line %h replayed on a new first value, poison %0d", lr.line, base.poison));
    endfunction

    // A read accepted after the previous residency started and before this
    // one did may have joined either, and may still wait for its R beat
    // behind other beats. Its answer may be the previous expectation.
    function void keep_alternative(req_rec r);
      r.burst.alt_valid[r.index]  = 1;
      r.burst.alt_data[r.index]   = r.burst.exp_data[r.index];
      r.burst.alt_poison[r.index] = r.burst.exp_poison[r.index];
      n_alternatives++;
    endfunction

    function bit earlier_residency(line_rec lr, req_rec r);
      if (r.t_acc <= lr.start_prev) return 1;
      if (r.kind == KIND_READ) return r.burst.rsp_count > r.index;
      if (r.kind == KIND_AMO) return r.amo.checked;
      return 0;
    endfunction

    // A patrol read of a tracked line repaired from the cache: its residency
    // takes the retained line in place of the raw data, and its write-back
    // puts that line back into DRAM. The reads that may belong to the
    // residency before it keep the alternative taken at the fill.
    function void repaired(bit [33:0] line);
      line_rec lr = get(line);
      n_repairs++;
      last_progress = cycle;
      note($sformatf("patrol read of line %h repaired from the cache", line));
      if (!lr.lost) begin
        fail($sformatf("patrol read of line %h repaired, but its DRAM copy was not lost", line));
        return;
      end
      rebase(lr, lr.kept, 0);
    endfunction

    // An uncorrectable fill replaces the anchor and every request since is
    // applied again on top of it.
    function void fill_ue(bit [33:0] line, lval_t raw);
      line_rec lr = get(line);
      lval_t   v;
      n_ue_fills++;
      lr.anchor = raw;
      v = raw;
      for (int i = 0; i < lr.reqs.size(); i++) begin
        v = apply(lr.reqs[i], v, 1);
        lr.vals[i] = v;
      end
      note($sformatf("UE fill of line %h, %0d requests replayed", line, lr.reqs.size()));
    endfunction

    // An error in one returned codeword only. The line is taken as the fill
    // gave it until the test ends that residency.
    function void fill_transient(bit [33:0] line, lval_t raw, lval_t good);
      fill_ue(line, raw);
      transient_good[line] = good;
    endfunction

    // The residency that saw a transient error is over, so the next read of
    // the line returns what DRAM held before it
    function void transient_over(bit [33:0] line);
      line_rec lr = get(line);
      if (!transient_good.exists(line)) begin
        fail($sformatf("line %h had no transient error to end", line));
        return;
      end
      if (dram.value(line) != transient_good[line])
        fail($sformatf("DRAM line %h changed during the residency of its transient error (poison %0d)",
                       line, dram.value(line).poison));
      lr.anchor = transient_good[line];
      lr.vals.delete();
      lr.reqs.delete();
      lr.clean_anchor = 1;
      transient_good.delete(line);
    endfunction

    function void write_command(bit [33:0] line, cw_t cw);
      line_rec lr = get(line);
      int      status;
      int      device;
      bit      marked;
      line_t   data;
      lval_t   v;
      int      first = -1;
      int      hits = 0;
      n_wb++;
      lr.write_cmds++;
      note($sformatf("write command line %h", line));
      lr.last_dram_cycle = cycle;
      last_progress = cycle;
      decode(cw, 0, 0, status, data, device, marked);
      if (status != DEC_CLEAN && status != DEC_POISON) begin
        fail($sformatf("line %h written with a codeword that decodes %0d, not clean or poison",
                       line, status));
        return;
      end
      v.data   = data;
      v.poison = (status == DEC_POISON);
      if (lr.anchor == v) begin
        first = 0;
        hits++;
      end
      for (int i = 0; i < lr.vals.size(); i++) begin
        if (lr.vals[i] == v) begin
          if (first < 0) first = i + 1;
          hits++;
        end
      end
      if (first < 0) begin
        lval_t c = lr.current();
        fail($sformatf({"line %h written back (poison %0d) with a value it never held since ",
                        "its last write; %0d requests since, model value poison %0d"}, line,
                       v.poison, lr.reqs.size(), c.poison));
        if (verbose) $display("  written %h\n  model   %h", v.data, c.data);
        return;
      end
      if (first > 0) begin
        lr.anchor = lr.vals[first-1];
        for (int i = 0; i < first; i++) begin
          void'(lr.vals.pop_front());
          void'(lr.reqs.pop_front());
        end
      end
      lr.clean_anchor = (hits == 1);
      lr.lost         = 0;
      lr.raw_based    = 0;
    endfunction

    // ------------------------------------------------------------------------
    // Responses
    // ------------------------------------------------------------------------

    // The register write lands a cycle or two before the testbench notes it
    function bit ue_mode_settled(longint since);
      return ue_mode_changed_at + 2 < since;
    endfunction

    function void amo_response(bit [9:0] tag, bit [127:0] data, bit [1:0] status);
      amo_exp e;
      n_amo_rsp++;
      last_progress = cycle;
      note($sformatf("atomic response tag %h status %0d", tag, status));
      if (!amo_out.exists(int'(tag))) begin
        fail($sformatf("atomic response for tag %h, which has no request outstanding", tag));
        return;
      end
      e = amo_out[int'(tag)];
      amo_out.delete(int'(tag));
      e.t_rsp   = cycle;
      e.checked = 1;
      if (!e.legal || e.fenced) begin
        if (is_vector_op(e.op) && !e.legal) n_vec_illegal++;
        if (e.fenced) n_fenced_rsp++;
        if (status != ST_DECERR || data != 0)
          fail($sformatf("%s atomic tag %h requester %0d op %0d size %0d addr %h: status %0d data %h, expected DECERR and 0",
                         e.fenced ? "fenced" : "illegal", tag, e.src, e.op, e.size, e.addr, status,
                         data));
        return;
      end
      if (!e.resolved) begin
        fail($sformatf("atomic tag %h answered before the tracker accepted it", tag));
        return;
      end
      if (is_vector_op(e.op)) n_vec_rsp[e.pipe]++;
      if (is_vector_op(e.op) && e.exp_poison) n_vec_poison++;
      if (e.exp_poison) begin
        bit ok_poison = (status == ST_POISON);
        bit ok_error = (status == ST_SLVERR);
        bit settled = ue_mode_settled(e.t_acc);
        if (!(settled ? (mode_ue_error ? ok_error : ok_poison) : (ok_poison || ok_error)))
          fail($sformatf("atomic tag %h on a poisoned line: status %0d, expected %s", tag,
                         status, mode_ue_error ? "SLVERR" : "POISON"));
      end else if (status != ST_OKAY) begin
        fail($sformatf("atomic tag %h op %0d addr %h: status %0d, expected OKAY", tag, e.op,
                       e.addr, status));
      end
      if (data != e.exp_data)
        fail($sformatf("atomic tag %h op %0d size %0d addr %h: old value %h, expected %h", tag,
                       e.op, e.size, e.addr, data, e.exp_data));
    endfunction

    function bit beat_fits(line_t data, bit [1:0] resp, bit user, line_t want, bit poison);
      if (poison && resp == RESP_SLVERR && user == 0) return 1;
      return resp == RESP_OKAY && user == poison && data == want;
    endfunction

    function void r_beat(bit [7:0] id, line_t data, bit [1:0] resp, bit last, bit user);
      axi_burst  b;
      int        i;
      n_r_beats++;
      last_progress = cycle;
      note($sformatf("R beat id %h", id));
      if (!r_out.exists(int'(id)) || r_out[int'(id)].size() == 0) begin
        fail($sformatf("R beat on id %h with no read outstanding", id));
        return;
      end
      b = r_out[int'(id)][0];
      i = b.rsp_count;
      b.rsp_count++;
      if (b.rsp_count == b.beats()) begin
        void'(r_out[int'(id)].pop_front());
        b.t_done = cycle;
      end
      if (last != (i == b.beats() - 1))
        fail($sformatf("RLAST %0d on beat %0d of %s", last, i, b.describe()));
      if (!b.resolved[i]) begin
        fail($sformatf("R beat %0d of %s before the tracker accepted it", i, b.describe()));
        return;
      end
      if (b.alt_valid[i] && !beat_fits(data, resp, user, b.exp_data[i], b.exp_poison[i]) &&
          beat_fits(data, resp, user, b.alt_data[i], b.alt_poison[i])) begin
        b.exp_data[i]   = b.alt_data[i];
        b.exp_poison[i] = b.alt_poison[i];
        n_alternatives_taken++;
      end
      if (b.exp_poison[i]) begin
        bit settled = ue_mode_settled(b.t_first_acc);
        bit as_error = (resp == RESP_SLVERR && user == 0);
        bit as_poison = (resp == RESP_OKAY && user == 1);
        if (!(settled ? (mode_ue_error ? as_error : as_poison) : (as_error || as_poison)))
          fail($sformatf("R beat %0d of %s on a poisoned line: RRESP %0d RUSER %0d", i,
                         b.describe(), resp, user));
        if (as_error) return;
      end else if (resp != RESP_OKAY || user != 0) begin
        fail($sformatf("R beat %0d of %s: RRESP %0d RUSER %0d, expected OKAY and 0", i,
                       b.describe(), resp, user));
      end

      // Every beat carries the whole line
      for (int n = 0; n < 64; n++) begin
        if (data[8*n+:8] != b.exp_data[i][8*n+:8]) begin
          fail($sformatf("R beat %0d of %s: byte %0d is %h, expected %h", i, b.describe(), n,
                         data[8*n+:8], b.exp_data[i][8*n+:8]));
          break;
        end
      end
    endfunction

    function void b_response(bit [7:0] id, bit [1:0] resp);
      axi_burst b;
      n_b++;
      last_progress = cycle;
      note($sformatf("B id %h", id));
      if (b_out.size() == 0) begin
        fail($sformatf("B on id %h with no write outstanding", id));
        return;
      end
      b = b_out.pop_front();
      b.t_done = cycle;
      if (b.id != id) fail($sformatf("B on id %h out of AW order, expected %s", id, b.describe()));
      if (resp != RESP_OKAY) fail($sformatf("BRESP %0d for %s", resp, b.describe()));
      if (b.acc_count != b.beats())
        fail($sformatf("B for %s after %0d of %0d beats were accepted", b.describe(),
                       b.acc_count, b.beats()));
    endfunction

    // ------------------------------------------------------------------------
    // Address handshakes
    // ------------------------------------------------------------------------

    function void ar_accepted(axi_burst b);
      b.t_addr = cycle;
      r_out[int'(b.id)].push_back(b);
      for (int i = 0; i < b.beats(); i++) begin
        beat_ref br = new();
        br.burst = b;
        br.index = i;
        if (b.beat_addr[i][6]) exp_rd1.push_back(br);
        else exp_rd0.push_back(br);
      end
    endfunction

    function void aw_accepted(axi_burst b);
      b.t_addr = cycle;
      b_out.push_back(b);
      for (int i = 0; i < b.beats(); i++) begin
        beat_ref br = new();
        br.burst = b;
        br.index = i;
        if (b.beat_addr[i][6]) exp_wr1.push_back(br);
        else exp_wr0.push_back(br);
      end
    endfunction

    // The handshake. A request admitted at it goes to its pipeline's
    // expectations now, a held one when it is admitted.
    function void amo_requested(amo_exp e);
      e.t_req = cycle;
      e.legal = amo_legal(e.op, e.size, e.addr);
      e.pipe  = e.addr[6];
      if (amo_out.exists(int'(e.tag)))
        fail($sformatf("testbench reused tag %h while outstanding", e.tag));
      amo_out[int'(e.tag)] = e;
      if (e.admitted) amo_admitted(e);
    endfunction

    function void amo_admitted(amo_exp e);
      if (!e.legal) return;
      if (e.pipe == 1) exp_amo1.push_back(e);
      else exp_amo0.push_back(e);
    endfunction

    // ------------------------------------------------------------------------
    // State queries
    // ------------------------------------------------------------------------

    function int outstanding();
      int n = amo_out.size() + b_out.size();
      foreach (r_out[id]) n += r_out[id].size();
      return n;
    endfunction

    function string pending_summary();
      string s = $sformatf("atomics %0d, writes %0d", amo_out.size(), b_out.size());
      int    nr = 0;
      foreach (r_out[id]) nr += r_out[id].size();
      s = {
        s,
        $sformatf(
            ", reads %0d; unaccepted beats rd %0d/%0d wr %0d/%0d amo %0d/%0d",
            nr,
            exp_rd0.size(),
            exp_rd1.size(),
            exp_wr0.size(),
            exp_wr1.size(),
            exp_amo0.size(),
            exp_amo1.size()
        )
      };
      foreach (amo_out[t]) begin
        s = {s, $sformatf("\n  atomic tag %h addr %h op %0d accepted %0d", t, amo_out[t].addr,
                          amo_out[t].op, amo_out[t].resolved)};
        break;
      end
      return s;
    endfunction

    // ------------------------------------------------------------------------
    // Reset and final state
    // ------------------------------------------------------------------------

    function void reset();
      exp_rd0.delete();
      exp_rd1.delete();
      exp_wr0.delete();
      exp_wr1.delete();
      exp_amo0.delete();
      exp_amo1.delete();
      amo_out.delete();
      r_out.delete();
      b_out.delete();
      n_vec_acc = '{0, 0};
      n_vec_rsp = '{0, 0};
      foreach (lines[l]) begin
        lines[l].anchor = dram.value(l);
        lines[l].vals.delete();
        lines[l].reqs.delete();
        lines[l].clean_anchor = 1;
        lines[l].lost         = 0;
        lines[l].raw_based    = 0;
      end
    endfunction

    function int final_check();
      int bad = 0;
      foreach (lines[l]) begin
        lval_t want = lines[l].lost ? lines[l].lost_raw : lines[l].current();
        lval_t have = dram.value(l);
        if (have != want) begin
          bad++;
          fail($sformatf("DRAM line %h holds poison %0d and %s data, model has poison %0d", l,
                         have.poison, (have.data == want.data) ? "the same" : "different",
                         want.poison));
        end
      end
      return bad;
    endfunction
  endclass

endpackage
