// GF(2^6) arithmetic, primitive polynomial x^6 + x + 1
// Included inside a module body; every function is combinational.

function [5:0] gf_mul;
  input [5:0] a;
  input [5:0] b;
  reg [10:0] product;
  integer i;
  begin
    product = 11'd0;
    for (i = 0; i < 6; i = i + 1) begin
      if (b[i]) product = product ^ ({5'd0, a} << i);
    end
    // reduce degrees 10 down to 6 with x^6 = x + 1
    for (i = 10; i >= 6; i = i - 1) begin
      if (product[i]) product = product ^ (11'b000_0100_0011 << (i - 6));
    end
    gf_mul = product[5:0];
  end
endfunction

function [5:0] gf_sq;
  input [5:0] a;
  begin
    gf_sq = gf_mul(a, a);
  end
endfunction

// alpha^e for e = 0..63 (alpha^63 = 1)
function [5:0] gf_alpha_pow;
  input [5:0] e;
  reg [5:0] value;
  reg [5:0] square;
  integer i;
  begin
    value  = 6'd1;
    square = 6'd2;
    for (i = 0; i < 6; i = i + 1) begin
      if (e[i]) value = gf_mul(value, square);
      square = gf_sq(square);
    end
    gf_alpha_pow = value;
  end
endfunction
