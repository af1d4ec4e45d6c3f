// APB4 protocol and error-flag rules of the register block
module ufd_regs_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [ 7:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,
    input logic [ 3:0] flag_events,
    input logic [ 3:0] err_flags,
    input logic [ 3:0] err_enable,
    input logic        window_event,
    input logic [15:0] window_latency,
    input logic        latency_seen
);

  logic        setup;
  logic [44:0] request;
  logic [ 3:0] events_q;
  logic        irq_expected;
  logic        was_running;

  assign setup   = psel && !penable;
  assign request = {paddr, pwrite, pwdata, pstrb};

  // Last cycle's events and interrupt condition
  always_ff @(posedge clk) begin
    events_q     <= rst_n ? flag_events : '0;
    irq_expected <= |(err_flags & err_enable);
    was_running  <= rst_n;
  end

  // Requester side
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);
  a_access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> psel && penable);
  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> $stable(request));

  // Completer side. A setup phase out of reset is answered in the access phase that follows.
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && (prdata == '0) && !irq);
  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> pready);
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);
  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready);
  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr && !pwrite |-> prdata == '0);
  a_idle_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) !(psel && penable && pready && !pwrite) |->
                   prdata == '0);

  // Flags and interrupt
  a_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n) (err_flags & events_q) == events_q);
  a_irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n) was_running |-> irq == irq_expected);

  // LATENCY_LAST reads the source's register, which changes only with a window event
  a_latency_held :
  assert property (@(posedge clk) disable iff (!rst_n) latency_seen && !window_event |-> $stable(
      window_latency
  ));

endmodule

bind ufd_regs ufd_regs_checker u_regs_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .irq           (irq),
    .flag_events   (flag_events),
    .err_flags     (err_flags),
    .err_enable    (err_enable),
    .window_event  (window_event),
    .window_latency(window_latency),
    .latency_seen  (latency_seen)
);
