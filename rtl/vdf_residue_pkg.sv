package vdf_residue_pkg;

  import vdf_pkg::*;

  localparam residue_t RESIDUE_NINE = residue_t'(9);

  // one value of 0 to 17 back to 0 to 8
  function automatic residue_t mod9_fold(logic [RESIDUE_W:0] value);
    return value >= (RESIDUE_W + 1)'(RESIDUE_NINE) ? residue_t'(value - (RESIDUE_W + 1)'(RESIDUE_NINE)) :
        residue_t'(value);
  endfunction

  function automatic residue_t mod9_add(residue_t a, residue_t b);
    return mod9_fold({1'b0, a} + {1'b0, b});
  endfunction

  function automatic residue_t mod9_neg(residue_t a);
    return a == '0 ? '0 : RESIDUE_NINE - a;
  endfunction

  function automatic residue_t mod9_sub(residue_t a, residue_t b);
    return mod9_add(a, mod9_neg(b));
  endfunction

  // 8 is -1 modulo 9, so the product folds as its low three bits less the bits above them
  function automatic residue_t mod9_mul(residue_t a, residue_t b);
    logic [2*RESIDUE_W-2:0] product;
    product = {{(RESIDUE_W - 1) {1'b0}}, a} * {{(RESIDUE_W - 1) {1'b0}}, b};
    return mod9_sub(residue_t'(product[2:0]), residue_t'(product[2*RESIDUE_W-2:3]));
  endfunction

endpackage
