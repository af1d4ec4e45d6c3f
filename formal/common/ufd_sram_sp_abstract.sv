// Formal stand-in for ufd_sram_sp, with free read data that holds until the next read
module ufd_sram_sp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 60
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic [        WIDTH-1:0] wmask,
    output logic [        WIDTH-1:0] rdata
);

  // Left undriven on purpose, because each proof script makes it a free value every cycle
  logic [WIDTH-1:0] any_word;

  logic unused_inputs;
  assign unused_inputs = ^{addr, wdata, wmask};

  always_ff @(posedge clk) begin
    if (en && !we) begin
      rdata <= any_word;
    end
  end

endmodule
