// ============================================================================
// macl_equiv_assert.v
// Open equivalence points turned into assertions
// ============================================================================

(* techmap_celltype = "$equiv" *)
module macl_equiv_assert (
    A,
    B,
    Y
);
  input A;
  input B;
  output Y;

  assign Y = A;

  \$assert _TECHMAP_REPLACE_ (
      .A (A == B),
      .EN(1'b1)
  );
endmodule
