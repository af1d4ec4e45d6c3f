// Register block: W1C error flags, PREADY through reset and PSLVERR decode
module ufd_regs_flag_checker
  import ufd_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [ 5:0] word,
    input logic [ 3:0] flag_data,
    input logic        low_lane,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,
    input cfg_t        cfg,
    input logic [ 3:0] events
);

  localparam logic [5:0] LAST_WORD = 6'h0D;
  localparam logic [5:0] ERR_FLAGS_WORD = 6'h03;
  localparam logic [5:0] ERR_ENABLE_WORD = 6'h04;

  logic       access;
  logic       unmapped;
  logic       flag_write;
  logic [3:0] flags;
  logic [3:0] enables;
  logic       irq_expected;
  logic       reset_seen;

  assign access = psel && penable && rst_n;
  assign unmapped = word > LAST_WORD;
  assign flag_write = access && pwrite && (word == ERR_FLAGS_WORD) && low_lane;

  // Reference flags, enables and interrupt
  always @(posedge clk) begin
    if (!rst_n) begin
      flags <= '0;
      enables <= '0;
      reset_seen <= 1'b1;
    end else begin
      flags <= events | (flag_write ? flags & ~flag_data : flags);
      if (access && pwrite && (word == ERR_ENABLE_WORD) && low_lane) begin
        enables <= flag_data;
      end
    end
    irq_expected <= rst_n && |(flags & enables);
  end

  property p_pready_in_reset;
    @(posedge clk) !rst_n |-> !pready && !irq;
  endproperty

  property p_pready_out_of_reset;
    @(posedge clk) rst_n |-> pready;
  endproperty

  property p_slverr_unmapped;
    @(posedge clk) disable iff (!rst_n) pslverr == (access && unmapped);
  endproperty

  property p_flags_read;
    @(posedge clk) disable iff (!rst_n || !reset_seen)
      access && !pwrite && word == ERR_FLAGS_WORD |-> prdata == 32'(flags);
  endproperty

  property p_unmapped_reads_zero;
    @(posedge clk) disable iff (!rst_n) access && !pwrite && unmapped |-> prdata == '0;
  endproperty

  property p_unmapped_write_ignored;
    @(posedge clk) disable iff (!rst_n) access && pwrite && unmapped |=> $stable(
        cfg
    );
  endproperty

  property p_irq_follows;
    @(posedge clk) disable iff (!rst_n || !reset_seen) irq == irq_expected;
  endproperty

  a_pready_in_reset :
  assert property (p_pready_in_reset)
  else $error("TEST FAILED: pready or irq high in reset");

  a_pready_out_of_reset :
  assert property (p_pready_out_of_reset)
  else $error("TEST FAILED: pready low out of reset");

  a_slverr_unmapped :
  assert property (p_slverr_unmapped)
  else $error("TEST FAILED: pslverr decode");

  a_flags_read :
  assert property (p_flags_read)
  else $error("TEST FAILED: error flags read back wrong");

  a_unmapped_reads_zero :
  assert property (p_unmapped_reads_zero)
  else $error("TEST FAILED: unmapped read not zero");

  a_unmapped_write_ignored :
  assert property (p_unmapped_write_ignored)
  else $error("TEST FAILED: unmapped write changed the configuration");

  a_irq_follows :
  assert property (p_irq_follows)
  else $error("TEST FAILED: irq does not follow the flags");

endmodule

bind ufd_regs ufd_regs_flag_checker u_regs_flag_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .psel     (psel),
    .penable  (penable),
    .pwrite   (pwrite),
    .word     (paddr[7:2]),
    .flag_data(pwdata[3:0]),
    .low_lane (pstrb[0]),
    .prdata   (prdata),
    .pready   (pready),
    .pslverr  (pslverr),
    .irq      (irq),
    .cfg      (cfg),
    .events   ({capacity_event, sequence_event, framing_event, overflow_event})
);
