// =============================================================================
// dff_map.v : flip-flop mapping with a gate per synchronous reset
// =============================================================================
// Every synchronous reset gets its own AND or OR gate at the flop D. Its data
// input and output are kept nets, so ABC maps and buffers the gate but cannot fold
// the reset into the next-state logic, where the gate models would turn a
// known reset into X. Module names are left unescaped because the flow reads
// the legal flop types from them.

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
  (* keep *) wire d_next;
  (* keep *) wire d_reset;

  assign d_next = D;

  $_AND_ reset_gate (
      .A(d_next),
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
  (* keep *) wire d_next;
  (* keep *) wire d_reset;

  assign d_next = D;

  $_NOT_ reset_inverter (
      .A(R),
      .Y(r_n)
  );

  $_OR_ reset_gate (
      .A(d_next),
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
  (* keep *) wire d_next;
  (* keep *) wire d_reset;

  assign d_next = D;

  $_NOT_ reset_inverter (
      .A(R),
      .Y(r_n)
  );

  $_AND_ reset_gate (
      .A(d_next),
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
  (* keep *) wire d_next;
  (* keep *) wire d_reset;

  assign d_next = D;

  $_OR_ reset_gate (
      .A(d_next),
      .B(R),
      .Y(d_reset)
  );

  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .CLK(C),
      .D  (d_reset),
      .Q  (Q)
  );
endmodule
