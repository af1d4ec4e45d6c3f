// Access rules of one single-port RAM
module ufd_sram_sp_checker #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 60
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [        WIDTH-1:0] wmask,
    input logic [        WIDTH-1:0] rdata
);

  // The RAM has no reset, so we skip the first two edges, where the owner's state may still
  // hold its random start-up value. The counter is a checker variable set up by the initial
  // block and is never part of the design.
  int unsigned             edges;
  logic                    enable_known;
  logic                    access_known;
  logic                    mask_known;
  logic                    read_before;
  logic        [WIDTH-1:0] rdata_before;

  initial edges = 0;

  always @(posedge clk) begin
    if (edges < 2) begin
      edges <= edges + 1;
    end
    read_before  <= en && !we;
    rdata_before <= rdata;
  end

  assign enable_known = !$isunknown(en);
  assign access_known = !$isunknown({we, addr});
  assign mask_known   = !$isunknown(wmask);

  property p_address_in_range;
    @(posedge clk) disable iff (edges < 2) en |-> 32'(addr) < DEPTH;
  endproperty

  property p_controls_known;
    @(posedge clk) disable iff (edges < 2)
      enable_known && (!en || access_known) && (!(en && we) || mask_known);
  endproperty

  property p_read_data_holds;
    @(posedge clk) disable iff (edges < 2) !read_before |-> rdata == rdata_before;
  endproperty

  a_address_in_range :
  assert property (p_address_in_range);
  a_controls_known :
  assert property (p_controls_known);
  a_read_data_holds :
  assert property (p_read_data_holds);

endmodule

bind ufd_sram_sp ufd_sram_sp_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_sram_sp_checker (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wmask(wmask),
    .rdata(rdata)
);
