// Formal stand-in for ufd_sync whose first stage can resolve either way when its input has
// just changed
module ufd_sync #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  // A change in the solver step just before a sampling edge lies inside the capture window, so
  // each bit that changed there may still be taken at its old value. The old value is kept on
  // the solver's own step, which the proof scripts map from the gclk attribute.
  (* gclk *)
  logic             step;

  logic             stepped_q;
  logic [WIDTH-1:0] d_before_q;
  logic [WIDTH-1:0] take_old;
  logic [WIDTH-1:0] meta_q;

  initial stepped_q = 1'b0;

  always_ff @(posedge step) begin
    stepped_q  <= 1'b1;
    d_before_q <= d;
  end

  // Left undriven on purpose, because each proof script makes it a free value every step
  logic [WIDTH-1:0] old_bits;

  assign take_old = stepped_q ? (old_bits & (d ^ d_before_q)) : '0;

  always_ff @(posedge clk) begin
    meta_q <= (d & ~take_old) | (d_before_q & take_old);
    q      <= meta_q;
  end

endmodule
