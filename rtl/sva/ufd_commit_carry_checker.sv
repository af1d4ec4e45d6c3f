// Carry rows in the commit unit are restarted by the first toggle of a basis, so that toggle must
// come after the extractor has read the old row
module ufd_commit_carry_checker (
    input logic clk,
    input logic rst_n,
    input logic basis_start,
    input logic extract_done,
    input logic toggle_valid
);

  logic extracted;

  always_ff @(posedge clk) begin
    if (!rst_n || basis_start) begin
      extracted <= 1'b0;
    end else if (extract_done) begin
      extracted <= 1'b1;
    end
  end

  a_toggle_after_extraction :
  assert property (@(posedge clk) disable iff (!rst_n) toggle_valid |-> extracted);

endmodule

bind ufd_top ufd_commit_carry_checker u_commit_carry_checker (
    .clk         (clk),
    .rst_n       (reset_n_q),
    .basis_start (ctrl.basis_start),
    .extract_done(ctrl.extract_done),
    .toggle_valid(toggle_bus.valid)
);
