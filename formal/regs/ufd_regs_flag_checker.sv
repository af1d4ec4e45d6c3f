// Register block: APB response timing, W1C error flags, read of the flags and PSLVERR decode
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
    input logic [ 3:0] events,
    input logic [ 3:0] err_flags,
    input logic [ 3:0] err_enable
);

  localparam logic [5:0] LAST_WORD = 6'h0D;
  localparam logic [5:0] ERR_FLAGS_WORD = 6'h03;
  localparam logic [5:0] ERR_ENABLE_WORD = 6'h04;

  logic       unmapped;
  logic       capture;
  logic       response_due;
  logic       done;
  logic       flag_write;
  logic       flags_read;
  logic       data_read;
  logic [3:0] flags;
  logic [3:0] enables;
  logic [3:0] flags_taken;
  logic       irq_expected;
  logic       reset_seen;

  // The response is taken in the setup cycle out of reset, or in the first access cycle when
  // the setup phase fell in reset, and shown in the cycle after
  assign unmapped = word > LAST_WORD;
  assign capture = rst_n && psel && (!penable || !response_due);
  assign done = rst_n && psel && penable && response_due;
  assign flag_write = done && pwrite && (word == ERR_FLAGS_WORD) && low_lane;
  assign flags_read = rst_n && response_due && !pwrite && (word == ERR_FLAGS_WORD);
  assign data_read = rst_n && response_due && !pwrite && !unmapped;

  // Reference response, flags, enables and interrupt
  always @(posedge clk) begin
    response_due <= capture;
    if (capture) flags_taken <= flags;
    if (!rst_n) begin
      flags <= '0;
      enables <= '0;
      reset_seen <= 1'b1;
    end else begin
      flags <= events | (flag_write ? flags & ~flag_data : flags);
      if (done && pwrite && (word == ERR_ENABLE_WORD) && low_lane) begin
        enables <= flag_data;
      end
    end
    irq_expected <= rst_n && |(flags & enables);
  end

  property p_ready;
    @(posedge clk) disable iff (!reset_seen) pready == (rst_n && response_due);
  endproperty

  property p_slverr;
    @(posedge clk) disable iff (!reset_seen) pslverr == (rst_n && response_due && unmapped);
  endproperty

  property p_irq_follows;
    @(posedge clk) disable iff (!reset_seen) irq == (rst_n && irq_expected);
  endproperty

  property p_flags_read;
    @(posedge clk) disable iff (!reset_seen) flags_read |-> prdata == 32'(flags_taken);
  endproperty

  property p_idle_reads_zero;
    @(posedge clk) disable iff (!reset_seen) !data_read |-> prdata == '0;
  endproperty

  property p_flags_match;
    @(posedge clk) disable iff (!rst_n || !reset_seen) err_flags == flags;
  endproperty

  property p_enables_match;
    @(posedge clk) disable iff (!rst_n || !reset_seen) err_enable == enables;
  endproperty

  property p_unmapped_write_ignored;
    @(posedge clk) disable iff (!rst_n) done && pwrite && unmapped |=> $stable(cfg);
  endproperty

  a_ready :
  assert property (p_ready)
  else $error("TEST FAILED: pready outside its access cycle or missing");

  a_slverr :
  assert property (p_slverr)
  else $error("TEST FAILED: pslverr decode");

  a_irq_follows :
  assert property (p_irq_follows)
  else $error("TEST FAILED: irq does not follow the flags");

  a_flags_read :
  assert property (p_flags_read)
  else $error("TEST FAILED: error flags read back other than in the setup cycle");

  a_idle_reads_zero :
  assert property (p_idle_reads_zero)
  else $error("TEST FAILED: read data not zero outside a mapped read");

  a_flags_match :
  assert property (p_flags_match)
  else $error("TEST FAILED: error flags differ from the reference");

  a_enables_match :
  assert property (p_enables_match)
  else $error("TEST FAILED: error enables differ from the reference");

  a_unmapped_write_ignored :
  assert property (p_unmapped_write_ignored)
  else $error("TEST FAILED: unmapped write changed the configuration");

endmodule

bind ufd_regs ufd_regs_flag_checker u_regs_flag_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .psel      (psel),
    .penable   (penable),
    .pwrite    (pwrite),
    .word      (paddr[7:2]),
    .flag_data (pwdata[3:0]),
    .low_lane  (pstrb[0]),
    .prdata    (prdata),
    .pready    (pready),
    .pslverr   (pslverr),
    .irq       (irq),
    .cfg       (cfg),
    .events    ({capacity_event, sequence_event, framing_event, overflow_event}),
    .err_flags (err_flags),
    .err_enable(err_enable)
);
