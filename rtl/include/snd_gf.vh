// ============================================================================
// snd_gf.vh : GF(2^8) constant functions of the chipkill code
// ============================================================================

// These are elaboration-time helpers for constant factors and tables. The
// datapath multiplies only by constants, through snd_gf_mul_const.
// snd_ecc.vh must be included first for GF_POLY.

// Multiply by alpha (x) modulo the field polynomial
function [7:0] gf_xtime;
  input [7:0] value;
  begin
    gf_xtime = {value[6:0], 1'b0} ^ (value[7] ? GF_POLY[7:0] : 8'h00);
  end
endfunction

// General product of two field elements
function [7:0] gf_mul;
  input [7:0] left;
  input [7:0] right;
  reg     [7:0] shifted;
  integer       bit_index;
  begin
    gf_mul  = 8'h00;
    shifted = left;
    for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
      if (right[bit_index]) begin
        gf_mul = gf_mul ^ shifted;
      end
      shifted = gf_xtime(shifted);
    end
  end
endfunction

// alpha^power
function [7:0] gf_alpha_pow;
  input integer power;
  integer step;
  begin
    gf_alpha_pow = 8'h01;
    for (step = 0; step < power; step = step + 1) begin
      gf_alpha_pow = gf_xtime(gf_alpha_pow);
    end
  end
endfunction

// Multiplicative inverse, value^254
function [7:0] gf_inverse;
  input [7:0] value;
  integer step;
  begin
    gf_inverse = 8'h01;
    for (step = 0; step < 254; step = step + 1) begin
      gf_inverse = gf_mul(gf_inverse, value);
    end
  end
endfunction

// Matrix of a constant multiply: byte b is factor * alpha^b
function [63:0] gf_columns;
  input [7:0] factor;
  integer column;
  begin
    gf_columns = 64'h0;
    for (column = 0; column < 8; column = column + 1) begin
      gf_columns[8*column+:8] = gf_mul(factor, gf_alpha_pow(column));
    end
  end
endfunction
