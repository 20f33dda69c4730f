// ============================================================================
// snd_gf.vh : GF(2^8) constant functions of the chipkill code
// ============================================================================

// These are elaboration-time helpers for constant factors and tables. The
// datapath multiplies only by constants, through snd_gf_mul_const.
// snd_ecc.vh must be included first for GF_POLY and SYM_W.

// Multiply by alpha (x) modulo the field polynomial
function [SYM_W-1:0] gf_xtime;
  input [SYM_W-1:0] value;
  begin
    gf_xtime = {value[SYM_W-2:0], 1'b0} ^ (value[SYM_W-1] ? GF_POLY[SYM_W-1:0] : {SYM_W{1'b0}});
  end
endfunction

// General product of two field elements
function [SYM_W-1:0] gf_mul;
  input [SYM_W-1:0] left;
  input [SYM_W-1:0] right;
  reg     [SYM_W-1:0] shifted;
  integer             bit_index;
  begin
    gf_mul  = {SYM_W{1'b0}};
    shifted = left;
    for (bit_index = 0; bit_index < SYM_W; bit_index = bit_index + 1) begin
      if (right[bit_index]) begin
        gf_mul = gf_mul ^ shifted;
      end
      shifted = gf_xtime(shifted);
    end
  end
endfunction

// alpha^power
function [SYM_W-1:0] gf_alpha_pow;
  input integer power;
  integer step;
  begin
    gf_alpha_pow = {{(SYM_W - 1) {1'b0}}, 1'b1};
    for (step = 0; step < power; step = step + 1) begin
      gf_alpha_pow = gf_xtime(gf_alpha_pow);
    end
  end
endfunction

// Multiplicative inverse, value^254
function [SYM_W-1:0] gf_inverse;
  input [SYM_W-1:0] value;
  integer step;
  begin
    gf_inverse = {{(SYM_W - 1) {1'b0}}, 1'b1};
    for (step = 0; step < (1 << SYM_W) - 2; step = step + 1) begin
      gf_inverse = gf_mul(gf_inverse, value);
    end
  end
endfunction

// Matrix of a constant multiply: byte b is factor * alpha^b
function [SYM_W*SYM_W-1:0] gf_columns;
  input [SYM_W-1:0] factor;
  integer column;
  begin
    gf_columns = {(SYM_W * SYM_W) {1'b0}};
    for (column = 0; column < SYM_W; column = column + 1) begin
      gf_columns[SYM_W*column+:SYM_W] = gf_mul(factor, gf_alpha_pow(column));
    end
  end
endfunction
