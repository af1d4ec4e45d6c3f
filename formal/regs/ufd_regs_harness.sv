// Register block: APB response timing, W1C error flags, read of the flags and PSLVERR decode
module ufd_regs_harness
  import ufd_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 psel,
    input logic                 penable,
    input logic                 pwrite,
    input logic [          7:0] paddr,
    input logic [         31:0] pwdata,
    input logic [          3:0] pstrb,
    input logic [          2:0] pprot,
    input logic                 busy,
    input logic                 experiment_open,
    input logic [BACKLOG_W-1:0] backlog,
    input logic [          3:0] windows_waiting,
    input logic                 round_event,
    input logic                 window_event,
    input logic [         15:0] window_latency,
    input logic                 overflow_event,
    input logic                 framing_event,
    input logic                 sequence_event,
    input logic                 capacity_event
);

  localparam logic [5:0] LAST_WORD = 6'h0D;
  localparam logic [5:0] ERR_FLAGS_WORD = 6'h03;
  localparam logic [5:0] ERR_ENABLE_WORD = 6'h04;

  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
  cfg_t        cfg;

  ufd_regs u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .cfg            (cfg),
      .busy           (busy),
      .experiment_open(experiment_open),
      .backlog        (backlog),
      .windows_waiting(windows_waiting),
      .round_event    (round_event),
      .window_event   (window_event),
      .window_latency (window_latency),
      .overflow_event (overflow_event),
      .framing_event  (framing_event),
      .sequence_event (sequence_event),
      .capacity_event (capacity_event)
  );

  // Start in reset
  logic started;
  logic checking;

  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  assign checking = started && rst_n;

  // Requester: PENABLE only with PSEL, and a setup phase, or an access phase without PREADY,
  // is followed by an access phase with the same request
  logic        hold;
  logic [44:0] request;
  logic [44:0] request_before;

  assign request = {paddr, pwrite, pwdata, pstrb};

  always_ff @(posedge clk) begin
    hold           <= psel && !(penable && pready);
    request_before <= request;
  end

  always_comb begin
    assume (!penable || psel);
    if (started && hold) begin
      assume (psel && penable && (request == request_before));
    end
  end

  // Reference response. It is taken in the setup cycle out of reset, or in the first access
  // cycle when the setup phase fell in reset, and shown in the cycle after.
  logic       unmapped;
  logic       capture;
  logic       response_due;
  logic       done;
  logic [3:0] flags_taken;

  assign unmapped = paddr[7:2] > LAST_WORD;
  assign capture  = rst_n && psel && (!penable || !response_due);
  assign done     = rst_n && psel && penable && response_due;

  // Reference flags and enables, written at the end of the access phase
  logic       flag_write;
  logic [3:0] events;
  logic [3:0] flags;
  logic [3:0] enables;

  assign flag_write = done && pwrite && (paddr[7:2] == ERR_FLAGS_WORD) && pstrb[0];
  assign events = {capacity_event, sequence_event, framing_event, overflow_event};

  always_ff @(posedge clk) begin
    response_due <= capture;
    if (capture) flags_taken <= flags;
    if (!rst_n) begin
      flags   <= '0;
      enables <= '0;
    end else begin
      flags <= events | (flag_write ? flags & ~pwdata[3:0] : flags);
      if (done && pwrite && (paddr[7:2] == ERR_ENABLE_WORD) && pstrb[0]) begin
        enables <= pwdata[3:0];
      end
    end
  end

  // An unmapped write leaves the configuration alone, and irq follows one cycle behind
  logic unmapped_write;
  cfg_t cfg_before;
  logic irq_expected;

  always_ff @(posedge clk) begin
    irq_expected   <= rst_n && |(flags & enables);
    unmapped_write <= checking && done && pwrite && unmapped;
    cfg_before     <= cfg;
  end

  // Properties. The response and irq are low in every reset cycle.
  always_comb begin
    if (started) begin
      assert (pready == (rst_n && response_due));
      assert (pslverr == (rst_n && response_due && unmapped));
      assert (irq == (rst_n && irq_expected));
      if (rst_n && response_due && !pwrite && (paddr[7:2] == ERR_FLAGS_WORD)) begin
        assert (prdata == 32'(flags_taken));
      end
      if (!(rst_n && response_due && !pwrite && !unmapped)) begin
        assert (prdata == '0);
      end
    end
    if (checking) begin
      assert (u_regs.err_flags == flags);
      assert (u_regs.err_enable == enables);
      if (unmapped_write) begin
        assert (cfg == cfg_before);
      end
    end
  end

endmodule
