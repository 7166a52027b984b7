// Synchronous reset gates for the gate-level netlist

// Each synchronous reset stays one library gate in front of its flop, so that
// a flop reached by reset is known in a simulation that starts from X. ABC
// otherwise folds the reset into reconvergent logic (r & ~r) that holds X.

// Reset to 0, active low or active high
(* techmap_celltype = "$_SDFF_PN0_ $_SDFF_PP0_" *)
module abx_gl_clear_flop (input C, input R, input D, output Q);
  parameter _TECHMAP_CELLTYPE_ = "";
  wire run;
  wire gated;
  generate
    if (_TECHMAP_CELLTYPE_ == "$_SDFF_PP0_") begin : g_high
      INVx1_ASAP7_75t_R u_inv (.A(R), .Y(run));
    end else begin : g_low
      assign run = R;
    end
  endgenerate
  AND2x2_ASAP7_75t_R u_gate (.A(D), .B(run), .Y(gated));
  \$_DFF_P_ u_flop (.C(C), .D(gated), .Q(Q));
endmodule

// Reset to 1, active low or active high
(* techmap_celltype = "$_SDFF_PN1_ $_SDFF_PP1_" *)
module abx_gl_set_flop (input C, input R, input D, output Q);
  parameter _TECHMAP_CELLTYPE_ = "";
  wire reset;
  wire gated;
  generate
    if (_TECHMAP_CELLTYPE_ == "$_SDFF_PN1_") begin : g_low
      INVx1_ASAP7_75t_R u_inv (.A(R), .Y(reset));
    end else begin : g_high
      assign reset = R;
    end
  endgenerate
  OR2x2_ASAP7_75t_R u_gate (.A(D), .B(reset), .Y(gated));
  \$_DFF_P_ u_flop (.C(C), .D(gated), .Q(Q));
endmodule
