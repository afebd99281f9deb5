// Residues modulo 3 for the check of the afterglow multiply-accumulate path.
package ulm_afterglow_pkg;

  localparam int RESIDUE_IN_W = 48;
  localparam int DIGITS = RESIDUE_IN_W / 2;

  typedef logic [1:0] residue_t;

  function automatic residue_t residue_add(input residue_t a, input residue_t b);
    logic [2:0] sum;
    sum = 3'(a) + 3'(b);
    return (sum >= 3'd3) ? 2'(sum - 3'd3) : 2'(sum);
  endfunction

  function automatic residue_t residue_mul(input residue_t a, input residue_t b);
    if (a == 2'd0 || b == 2'd0) return 2'd0;
    return (a == b) ? 2'd1 : 2'd2;
  endfunction

  // Base-4 digits each keep their value modulo 3, because 4 = 1 (mod 3), so
  // the digit sum is folded twice more in the same way.
  function automatic residue_t residue_unsigned(input logic [RESIDUE_IN_W-1:0] value);
    logic [6:0] digits;
    logic [3:0] folded;
    logic [2:0] tail;
    digits = '0;
    for (int i = 0; i < DIGITS; i++) begin
      digits = digits + 7'(value[2*i+:2]);
    end
    folded = 4'(digits[1:0]) + 4'(digits[3:2]) + 4'(digits[5:4]) + 4'(digits[6]);
    tail   = 3'(folded[1:0]) + 3'(folded[3:2]);
    return (tail >= 3'd3) ? 2'(tail - 3'd3) : 2'(tail);
  endfunction

  // A two's complement value of even width W is its unsigned value minus 2^W,
  // and 2^W = 1 (mod 3), so a set sign adds 2.
  function automatic residue_t residue_signed(input logic [RESIDUE_IN_W-1:0] value,
                                              input logic sign);
    return residue_add(residue_unsigned(value), sign ? 2'd2 : 2'd0);
  endfunction

endpackage
