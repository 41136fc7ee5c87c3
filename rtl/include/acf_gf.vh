// GF(2^SYM_W) arithmetic over FIELD_POLY, alpha = x.
// Usable as constant functions and in combinational logic.

function integer acf_clog2;
  input integer value;
  integer rem;
  begin
    rem = value - 1;
    acf_clog2 = 0;
    while (rem > 0) begin
      acf_clog2 = acf_clog2 + 1;
      rem = rem >> 1;
    end
    if (acf_clog2 == 0) acf_clog2 = 1;
  end
endfunction

function [SYM_W-1:0] gf_mul;
  input [SYM_W-1:0] a;
  input [SYM_W-1:0] b;
  reg [SYM_W-1:0] acc;
  reg [SYM_W-1:0] shifted;
  integer i;
  begin
    acc = {SYM_W{1'b0}};
    shifted = a;
    for (i = 0; i < SYM_W; i = i + 1) begin
      if (b[i]) acc = acc ^ shifted;
      if (shifted[SYM_W-1]) shifted = (shifted << 1) ^ FIELD_POLY[SYM_W-1:0];
      else shifted = shifted << 1;
    end
    gf_mul = acc;
  end
endfunction

// alpha^e for any integer e, negative included
function [SYM_W-1:0] gf_alpha_pow;
  input integer e;
  integer r;
  integer i;
  reg [SYM_W-1:0] acc;
  reg [SYM_W-1:0] base;
  begin
    r = e % ((1 << SYM_W) - 1);
    if (r < 0) r = r + ((1 << SYM_W) - 1);
    acc = {{(SYM_W - 1) {1'b0}}, 1'b1};
    base = {{(SYM_W - 2) {1'b0}}, 2'b10};
    for (i = 0; i < SYM_W; i = i + 1) begin
      if (r[i]) acc = gf_mul(acc, base);
      base = gf_mul(base, base);
    end
    gf_alpha_pow = acc;
  end
endfunction

// a^(2^m - 2); elaboration-time tables only
function [SYM_W-1:0] gf_inv_const;
  input [SYM_W-1:0] a;
  reg [SYM_W-1:0] acc;
  reg [SYM_W-1:0] base;
  integer i;
  begin
    acc = {{(SYM_W - 1) {1'b0}}, 1'b1};
    base = a;
    for (i = 1; i < SYM_W; i = i + 1) begin
      base = gf_mul(base, base);
      acc = gf_mul(acc, base);
    end
    gf_inv_const = acc;
  end
endfunction
