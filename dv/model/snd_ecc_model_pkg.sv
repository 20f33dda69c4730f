// ============================================================================
// snd_ecc_model_pkg.sv : chipkill code model for the testbench
// ============================================================================

package snd_ecc_model_pkg;

  typedef bit [511:0] line_t;
  typedef bit [639:0] cw_t;
  typedef bit [7:0] sym_t;

  // Decoder status
  localparam int DEC_CLEAN = 0;
  localparam int DEC_CORRECTED = 1;
  localparam int DEC_UE = 2;
  localparam int DEC_POISON = 3;

  // Geometry
  localparam int DEVICES = 10;
  localparam int DATA_DEVICES = 8;
  localparam int CODEWORDS = 8;
  localparam int BEATS = 16;
  localparam int BEAT_W = 40;
  localparam int NIBBLE_W = 4;
  localparam int X8_DEVICES = 5;
  localparam int X8_DQS = 8;

  // --------------------------------------------------------------------------
  // GF(2^8) arithmetic, x^8+x^4+x^3+x^2+1
  // --------------------------------------------------------------------------

  function automatic sym_t gf_mul(sym_t a, sym_t b);
    sym_t p = 0;
    sym_t s = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) p ^= s;
      s = {s[6:0], 1'b0} ^ (s[7] ? 8'h1d : 8'h00);
    end
    return p;
  endfunction

  sym_t exp_table[255];
  int   log_table[256];
  bit   tables_ready = 0;

  function automatic void build_tables();
    sym_t v = 8'h01;
    for (int i = 0; i < 255; i++) begin
      exp_table[i] = v;
      log_table[v] = i;
      v = gf_mul(v, 8'h02);
    end
    tables_ready = 1;
  endfunction

  function automatic sym_t gf_pow(int power);
    if (!tables_ready) build_tables();
    power = power % 255;
    if (power < 0) power += 255;
    return exp_table[power];
  endfunction

  function automatic sym_t gf_inv(sym_t a);
    if (!tables_ready) build_tables();
    return exp_table[(255 - log_table[a]) % 255];
  endfunction

  // Polynomial position of device k
  function automatic int dev_pos(int k);
    return 9 - k;
  endfunction

  // Device at polynomial position p
  function automatic int pos_dev(int p);
    return 9 - p;
  endfunction

  // --------------------------------------------------------------------------
  // Codeword layout
  // --------------------------------------------------------------------------

  function automatic sym_t get_sym(cw_t cw, int dev, int j);
    return {cw[40*(2*j+1)+4*dev+:4], cw[40*(2*j)+4*dev+:4]};
  endfunction

  function automatic cw_t put_sym(cw_t cw, int dev, int j, sym_t s);
    cw[40*(2*j+1)+4*dev+:4] = s[7:4];
    cw[40*(2*j)+4*dev+:4]   = s[3:0];
    return cw;
  endfunction

  function automatic cw_t data_to_cw(line_t d);
    cw_t cw = '0;
    for (int n = 0; n < 64; n++) begin
      int b = n / 4;
      int i = n % 4;
      cw[40*b+4*(2*i)+:4]   = d[8*n+:4];
      cw[40*b+4*(2*i+1)+:4] = d[8*n+4+:4];
    end
    return cw;
  endfunction

  function automatic line_t cw_to_data(cw_t cw);
    line_t d = '0;
    for (int n = 0; n < 64; n++) begin
      int b = n / 4;
      int i = n % 4;
      d[8*n+:4]   = cw[40*b+4*(2*i)+:4];
      d[8*n+4+:4] = cw[40*b+4*(2*i+1)+:4];
    end
    return d;
  endfunction

  // --------------------------------------------------------------------------
  // Encode
  // --------------------------------------------------------------------------

  // Poison shares from the generated constant table that the encoder and
  // decoder share. Each is checked against the code at the start of a run
  // (poison_pattern_fault).
  localparam int CW_W = 640;
  localparam int LINE_W = 512;
`include "snd_poison.vh"

  localparam int POISON_SHARES = 3;
  localparam int POISON_DEVICE[POISON_SHARES] = '{
      int'(POISON_DEVICE_A), int'(POISON_DEVICE_B), int'(POISON_DEVICE_C)};
  localparam bit [63:0] POISON_SHARE[POISON_SHARES] = '{
      POISON_SHARE_A, POISON_SHARE_B, POISON_SHARE_C};

  function automatic cw_t add_poison(cw_t cw);
    for (int i = 0; i < POISON_SHARES; i++)
      for (int j = 0; j < CODEWORDS; j++)
        cw = put_sym(cw, POISON_DEVICE[i], j,
                     get_sym(cw, POISON_DEVICE[i], j) ^ POISON_SHARE[i][8*j+:8]);
    return cw;
  endfunction

  // Check symbols p1 (device 8, x^1) and p0 (device 9, x^0) satisfy
  // c(1) = 0 and c(alpha) = 0, so p1 = (A + B) / (1 + alpha) and p0 = A + p1.
  function automatic cw_t encode(line_t d, bit poison);
    cw_t  cw = data_to_cw(d);
    sym_t inv3 = gf_inv(8'h03);
    for (int j = 0; j < 8; j++) begin
      sym_t a = 0;
      sym_t b = 0;
      sym_t p1;
      sym_t p0;
      for (int k = 0; k < 8; k++) begin
        sym_t s = get_sym(cw, k, j);
        a ^= s;
        b ^= gf_mul(s, gf_pow(dev_pos(k)));
      end
      p1 = gf_mul(a ^ b, inv3);
      p0 = a ^ p1;
      cw = put_sym(cw, 8, j, p1);
      cw = put_sym(cw, 9, j, p0);
    end
    if (poison) cw = add_poison(cw);
    return cw;
  endfunction

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  function automatic sym_t poison_k(int j);
    return gf_pow(j) ^ gf_pow(j + 1);
  endfunction

  // Data of a poisoned line as stored, without the data device shares
  function automatic line_t poison_data(cw_t cw);
    for (int i = 0; i < POISON_SHARES; i++) begin
      if (POISON_DEVICE[i] >= DATA_DEVICES) continue;
      for (int j = 0; j < CODEWORDS; j++)
        cw = put_sym(cw, POISON_DEVICE[i], j,
                     get_sym(cw, POISON_DEVICE[i], j) ^ POISON_SHARE[i][8*j+:8]);
    end
    return cw_to_data(cw);
  endfunction

  // Error value on one DQ of a nibble: bits q and q+4 only
  function automatic bit single_dq(sym_t e);
    for (int q = 0; q < NIBBLE_W; q++)
      if (e != 0 && (e & ~(8'h11 << q)) == 0) return 1;
    return 0;
  endfunction

  // x8 device of an x4 device
  function automatic int x8_of(int k);
    return k / 2;
  endfunction

  function automatic void syndromes(cw_t cw, output sym_t s0[8], output sym_t s1[8]);
    for (int j = 0; j < 8; j++) begin
      s0[j] = 0;
      s1[j] = 0;
      for (int k = 0; k < 10; k++) begin
        sym_t s = get_sym(cw, k, j);
        s0[j] ^= s;
        s1[j] ^= gf_mul(s, gf_pow(dev_pos(k)));
      end
    end
  endfunction

  // Position p with S1 = S0 * alpha^p, or -1
  function automatic int locate(sym_t s0, sym_t s1);
    for (int p = 0; p < 10; p++) begin
      if (gf_mul(s0, gf_pow(p)) == s1) return p;
    end
    return -1;
  endfunction

  // Status, corrected or raw data, device and marked flag, in either mode.
  // The mark names an x4 device in both modes. In x8 mode the device of a
  // CORRECTED line is the x8 device of the corrected nibble.
  function automatic void decode_mode(cw_t cw, bit x8, bit mark_valid, int mark_dev,
                                      output int status, output line_t data, output int device,
                                      output bit marked);
    sym_t s0[8];
    sym_t s1[8];
    bit   all_clean = 1;
    bit   poison_sig = 1;
    bit   fixable = 1;
    int   pos = -1;
    int   dirty = 0;
    int   dirty_j = 0;
    cw_t  fixed = cw;
    syndromes(cw, s0, s1);
    device = 0;
    marked = 0;
    data   = cw_to_data(cw);
    if (mark_valid && mark_dev > 9) mark_valid = 0;

    // Erasure decode
    if (mark_valid) begin
      int   pm = dev_pos(mark_dev);
      bit   pass = 1;
      bit   zero = 1;
      sym_t inv_am = gf_inv(gf_pow(pm));
      for (int j = 0; j < 8; j++) begin
        if (gf_mul(s0[j], gf_pow(pm)) != s1[j]) pass = 0;
        if (s0[j] != 0) zero = 0;
        fixed = put_sym(fixed, mark_dev, j, get_sym(fixed, mark_dev, j) ^ s0[j]);
        if ((s0[j] ^ gf_mul(s1[j], inv_am)) != poison_k(j)) poison_sig = 0;
      end
      if (pass && zero) begin
        status = DEC_CLEAN;
      end else if (pass) begin
        status = DEC_CORRECTED;
        device = x8 ? x8_of(mark_dev) : mark_dev;
        marked = 1;
        data   = cw_to_data(fixed);
      end else if (poison_sig) begin
        status = DEC_POISON;
        data   = poison_data(cw);
      end else begin
        status = DEC_UE;
      end
      return;
    end

    // Plain decode
    for (int j = 0; j < 8; j++) begin
      if (s0[j] != 0 || s1[j] != 0) all_clean = 0;
      if (s0[j] != poison_k(j) || s1[j] != 0) poison_sig = 0;
      if (s0[j] != 0 || s1[j] != 0) begin
        int p = (s0[j] != 0 && s1[j] != 0) ? locate(s0[j], s1[j]) : -1;
        dirty++;
        dirty_j = j;
        if (p < 0) fixable = 0;
        else if (pos < 0) pos = p;
        else if (pos != p) fixable = 0;
      end
    end

    // A lone codeword is corrected in x8 mode only for a one-DQ error value
    if (x8 && dirty == 1 && !single_dq(s0[dirty_j])) fixable = 0;

    if (all_clean) begin
      status = DEC_CLEAN;
    end else if (poison_sig) begin
      status = DEC_POISON;
      data   = poison_data(cw);
    end else if (fixable) begin
      int dev = pos_dev(pos);
      for (int j = 0; j < 8; j++) begin
        fixed = put_sym(fixed, dev, j, get_sym(fixed, dev, j) ^ s0[j]);
      end
      status = DEC_CORRECTED;
      device = x8 ? x8_of(dev) : dev;
      data   = cw_to_data(fixed);
    end else begin
      status = DEC_UE;
    end
  endfunction

  // x4 mode decode
  function automatic void decode(cw_t cw, bit mark_valid, int mark_dev, output int status,
                                 output line_t data, output int device, output bit marked);
    decode_mode(cw, 0, mark_valid, mark_dev, status, data, device, marked);
  endfunction

  // --------------------------------------------------------------------------
  // Poison pattern check
  // --------------------------------------------------------------------------

  // The shares must give the signature, lie in three different x8 devices
  // and put two shares on data devices. Returns an empty string when they do.
  function automatic string poison_pattern_fault();
    cw_t  cw = add_poison('0);
    sym_t s0[8];
    sym_t s1[8];
    int   data_shares = 0;
    syndromes(cw, s0, s1);
    for (int j = 0; j < CODEWORDS; j++) begin
      if (s0[j] != poison_k(j) || s1[j] != 0)
        return $sformatf("codeword %0d gives S0 %h S1 %h", j, s0[j], s1[j]);
      if (POISON_S0[8*j+:8] != poison_k(j))
        return $sformatf("the table gives K_%0d = %h, the code %h", j, POISON_S0[8*j+:8],
                         poison_k(j));
    end
    for (int i = 0; i < POISON_SHARES; i++) begin
      if (POISON_DEVICE[i] < DATA_DEVICES) data_shares++;
      for (int k = 0; k < i; k++)
        if (x8_of(POISON_DEVICE[i]) == x8_of(POISON_DEVICE[k]))
          return $sformatf("shares on devices %0d and %0d lie in one x8 device",
                           POISON_DEVICE[k], POISON_DEVICE[i]);
    end
    if (data_shares != 2) return $sformatf("%0d shares on data devices", data_shares);
    return "";
  endfunction

  // --------------------------------------------------------------------------
  // Calls from module code
  // --------------------------------------------------------------------------

  // Module code calls the code through these class methods, which a
  // simulator keeps as one copy instead of expanding it at every call.
  class ecc_calls;
    static function cw_t encode_line(line_t d, bit poison);
      return encode(d, poison);
    endfunction

    static function void decode_line(cw_t cw, bit mark_valid, int mark_dev, output int status,
                                     output line_t data, output int device, output bit marked);
      decode(cw, mark_valid, mark_dev, status, data, device, marked);
    endfunction

    static function void decode_line_mode(cw_t cw, bit x8, bit mark_valid, int mark_dev,
                                          output int status, output line_t data,
                                          output int device, output bit marked);
      decode_mode(cw, x8, mark_valid, mark_dev, status, data, device, marked);
    endfunction
  endclass

endpackage
