// Synchronous reset gates for the gate-level netlist

// Each synchronous reset stays one library gate in front of its flop, so that
// a flop reached by reset is known in a simulation that starts from X. ABC
// otherwise folds the reset into reconvergent logic (r & ~r) that holds X.

module \$_SDFF_PN0_ (input C, input R, input D, output Q);
  wire gated;
  AND2x2_ASAP7_75t_R u_gate (.A(D), .B(R), .Y(gated));
  \$_DFF_P_ u_flop (.C(C), .D(gated), .Q(Q));
endmodule

module \$_SDFF_PN1_ (input C, input R, input D, output Q);
  wire reset;
  wire gated;
  INVx1_ASAP7_75t_R u_inv (.A(R), .Y(reset));
  OR2x2_ASAP7_75t_R u_gate (.A(D), .B(reset), .Y(gated));
  \$_DFF_P_ u_flop (.C(C), .D(gated), .Q(Q));
endmodule

module \$_SDFF_PP0_ (input C, input R, input D, output Q);
  wire run;
  wire gated;
  INVx1_ASAP7_75t_R u_inv (.A(R), .Y(run));
  AND2x2_ASAP7_75t_R u_gate (.A(D), .B(run), .Y(gated));
  \$_DFF_P_ u_flop (.C(C), .D(gated), .Q(Q));
endmodule

module \$_SDFF_PP1_ (input C, input R, input D, output Q);
  wire gated;
  OR2x2_ASAP7_75t_R u_gate (.A(D), .B(R), .Y(gated));
  \$_DFF_P_ u_flop (.C(C), .D(gated), .Q(Q));
endmodule
