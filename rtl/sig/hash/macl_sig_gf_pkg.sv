// ============================================================================
// macl_sig_gf_pkg.sv
// AES S-box steps in a composite field
// ============================================================================

package macl_sig_gf_pkg;

  // --------------------------------------------------------------------------
  // Basis changes
  // --------------------------------------------------------------------------
  // Row i holds the input bits that XOR into output bit i. The AES generator
  // x (0x02) is the tower element 0x9A, a root of x^8 + x^4 + x^3 + x + 1,
  // so column j of ToTower is 0x9A to the power j. FromTower is the inverse
  // map merged with the linear part of the affine map.
  localparam logic [7:0][7:0] ToTower = {
    8'b10011011,
    8'b00000001,
    8'b01100001,
    8'b01001111,
    8'b11100111,
    8'b01110001,
    8'b01100011,
    8'b11100001
  };

  localparam logic [7:0][7:0] FromTower = {
    8'b10000010,
    8'b10001000,
    8'b00010100,
    8'b10001010,
    8'b10001111,
    8'b11010110,
    8'b00100011,
    8'b00100101
  };

  localparam logic [7:0] AffineConstant = 8'h63;

  function automatic logic [7:0] change_basis(logic [7:0][7:0] matrix, logic [7:0] value);
    logic [7:0] result;
    for (int i = 0; i < 8; i++) begin
      result[i] = ^(matrix[i] & value);
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // GF(2^2), normal basis {W^2, W}, W^2 + W + 1 = 0
  // --------------------------------------------------------------------------
  function automatic logic [1:0] gf4_mul(logic [1:0] a, logic [1:0] b);
    logic shared;
    shared = (a[1] ^ a[0]) & (b[1] ^ b[0]);
    return {(a[1] & b[1]) ^ shared, (a[0] & b[0]) ^ shared};
  endfunction

  // Also the inverse, since a^3 = 1 for every nonzero a
  function automatic logic [1:0] gf4_square(logic [1:0] a);
    return {a[0], a[1]};
  endfunction

  // Product with N = W^2
  function automatic logic [1:0] gf4_scale_n(logic [1:0] a);
    return {a[0], a[1] ^ a[0]};
  endfunction

  // --------------------------------------------------------------------------
  // GF(2^4), normal basis {Z^4, Z}, Z^2 + Z + N = 0
  // --------------------------------------------------------------------------
  function automatic logic [3:0] gf16_mul(logic [3:0] a, logic [3:0] b);
    logic [1:0] shared;
    shared = gf4_scale_n(gf4_mul(a[3:2] ^ a[1:0], b[3:2] ^ b[1:0]));
    return {gf4_mul(a[3:2], b[3:2]) ^ shared, gf4_mul(a[1:0], b[1:0]) ^ shared};
  endfunction

  // Square times nu = W Z, which reduces to three XORs
  function automatic logic [3:0] gf16_square_scale(logic [3:0] a);
    return {a[2] ^ a[0], a[3] ^ a[1], a[1] ^ a[0], a[0]};
  endfunction

  function automatic logic [3:0] gf16_inverse(logic [3:0] a);
    logic [1:0] theta;
    logic [1:0] theta_inverse;
    theta = gf4_mul(a[3:2], a[1:0]) ^ gf4_scale_n(gf4_square(a[3:2] ^ a[1:0]));
    theta_inverse = gf4_square(theta);
    return {gf4_mul(theta_inverse, a[1:0]), gf4_mul(theta_inverse, a[3:2])};
  endfunction

  // --------------------------------------------------------------------------
  // GF(2^8), normal basis {Y^16, Y}, Y^2 + Y + nu = 0
  // --------------------------------------------------------------------------
  // Zero has no inverse and comes out as zero, as the S-box requires.
  function automatic logic [7:0] gf256_inverse(logic [7:0] a);
    logic [3:0] theta;
    logic [3:0] theta_inverse;
    theta = gf16_mul(a[7:4], a[3:0]) ^ gf16_square_scale(a[7:4] ^ a[3:0]);
    theta_inverse = gf16_inverse(theta);
    return {gf16_mul(theta_inverse, a[3:0]), gf16_mul(theta_inverse, a[7:4])};
  endfunction

  // --------------------------------------------------------------------------
  // S-box and its two halves
  // --------------------------------------------------------------------------
  // The halves let a pipeline register sit between the inverse and the
  // output map, which is linear and merges with the step after it.
  function automatic logic [7:0] tower_inverse(logic [7:0] value);
    return gf256_inverse(change_basis(ToTower, value));
  endfunction

  function automatic logic [7:0] from_tower(logic [7:0] value);
    return change_basis(FromTower, value) ^ AffineConstant;
  endfunction

  function automatic logic [7:0] substitute(logic [7:0] value);
    return from_tower(tower_inverse(value));
  endfunction

endpackage
