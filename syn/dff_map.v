// =============================================================================
// dff_map.v : flip-flop mapping with a gate per synchronous reset
// =============================================================================
// Every synchronous reset is mapped to its own AND or OR cell at the flop D.
// ABC never sees these cells, so it cannot fold the reset into next-state
// logic, where the gate models turn a known reset into X. Module names are
// left unescaped because the flow reads the legal flop types from them.

module $_DFF_P_ (
    input  D,
    input  C,
    output Q
);
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (D),
      .Q  (Q)
  );
endmodule

// Active-low reset to 0
module $_SDFF_PN0_ (
    input  D,
    input  C,
    input  R,
    output Q
);
  wire d_reset;

  AND2x2_ASAP7_75t_R reset_gate (
      .A(D),
      .B(R),
      .Y(d_reset)
  );

  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (d_reset),
      .Q  (Q)
  );
endmodule

// Active-low reset to 1
module $_SDFF_PN1_ (
    input  D,
    input  C,
    input  R,
    output Q
);
  wire r_n;
  wire d_reset;

  $_NOT_ reset_inverter (
      .A(R),
      .Y(r_n)
  );

  OR2x2_ASAP7_75t_R reset_gate (
      .A(D),
      .B(r_n),
      .Y(d_reset)
  );

  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (d_reset),
      .Q  (Q)
  );
endmodule

// Active-high reset to 0
module $_SDFF_PP0_ (
    input  D,
    input  C,
    input  R,
    output Q
);
  wire r_n;
  wire d_reset;

  $_NOT_ reset_inverter (
      .A(R),
      .Y(r_n)
  );

  AND2x2_ASAP7_75t_R reset_gate (
      .A(D),
      .B(r_n),
      .Y(d_reset)
  );

  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (d_reset),
      .Q  (Q)
  );
endmodule

// Active-high reset to 1
module $_SDFF_PP1_ (
    input  D,
    input  C,
    input  R,
    output Q
);
  wire d_reset;

  OR2x2_ASAP7_75t_R reset_gate (
      .A(D),
      .B(R),
      .Y(d_reset)
  );

  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (d_reset),
      .Q  (Q)
  );
endmodule
