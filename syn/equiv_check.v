// =============================================================================
// equiv_check.v : equivalence cell as a checked gold buffer
// =============================================================================
module \$equiv (
    A,
    B,
    Y
);
  input A, B;
  output Y;

  assign Y = A;

  always @* assert (A == B);
endmodule
