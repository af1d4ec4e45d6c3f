// Two-flop synchronizer for a signal from another clock domain
module ufd_sync #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  // The flops carry no reset. They hold the other domain's state, which a reset of this domain
  // does not change, and a reset value would show the far side as idle with an empty pointer for
  // two cycles, long enough for the crossing handshake to act on it. They settle to the far
  // side's value two edges after any change. A multi-bit d must be Gray coded or held stable
  // while it crosses.
  logic [WIDTH-1:0] meta_q;

  always_ff @(posedge clk) begin
    meta_q <= d;
    q      <= meta_q;
  end

endmodule
