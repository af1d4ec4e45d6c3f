// Valid/ready rules of one link: valid holds until accepted, with a stable payload
module ufd_handshake_checker #(
  parameter int unsigned WIDTH = 1
) (
  input logic             clk,
  input logic             rst_n,
  input logic             valid,
  input logic             ready,
  input logic [WIDTH-1:0] payload
);

  property p_valid_holds;
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  property p_payload_stable;
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload);
  endproperty

  property p_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(valid) && (!valid || !$isunknown(payload));
  endproperty

  a_valid_holds : assert property (p_valid_holds);
  a_payload_stable : assert property (p_payload_stable);
  a_known : assert property (p_known);

endmodule
