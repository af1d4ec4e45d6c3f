// Proof-only mapping of every clocked flop to a flop of the solver step, enabled by its clock

(* techmap_celltype = "$dff" *)
module _ufd_clock_edge_dff (
    CLK,
    D,
    Q
);

  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;

  input CLK;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  // A clock that is high in a step takes its rising edge in that step
  \$ff #(
      .WIDTH(WIDTH)
  ) _TECHMAP_REPLACE_ (
      .D(CLK == CLK_POLARITY ? D : Q),
      .Q(Q)
  );

endmodule
