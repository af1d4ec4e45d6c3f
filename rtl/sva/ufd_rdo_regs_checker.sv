// APB4 response, memory request, flag, counter and interrupt rules of the register block
module ufd_rdo_regs_checker
  import ufd_rdo_pkg::*;
#(
    parameter int unsigned COUNTERS = 10,
    parameter int unsigned CAL_ADDR_BITS = 10
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       psel,
    input logic                       penable,
    input logic                       pwrite,
    input logic   [   APB_ADDR_W-3:0] word_addr,
    input logic   [   APB_DATA_W-1:0] pwdata,
    input logic   [ APB_DATA_W/8-1:0] pstrb,
    input logic   [   APB_DATA_W-1:0] prdata,
    input logic                       pready,
    input logic                       pslverr,
    input logic                       irq,
    input logic   [              2:0] ctrl,
    input logic   [    COUNTER_W-1:0] counter        [COUNTERS],
    input logic   [      COUNT_W-1:0] counter_event  [COUNTERS],
    input logic   [     COUNTERS-1:0] counter_clear,
    input logic   [       FLAG_W-1:0] flags,
    input logic   [       FLAG_W-1:0] flag_events,
    input logic   [       FLAG_W-1:0] irq_enable,
    input logic                       table_request,
    input logic                       table_done,
    input logic                       table_write,
    input kind_e                      table_kind,
    input qubit_t                     table_qubit,
    input logic   [   CAL_WORD_W-1:0] table_word,
    input logic   [   APB_DATA_W-1:0] table_wdata,
    input logic   [   APB_DATA_W-1:0] table_wmask,
    input logic                       shot_request,
    input logic                       shot_done,
    input logic                       shot_read_state,
    input logic   [  SHOT_ADDR_W-1:0] shot_addr,
    input logic   [CAL_ADDR_BITS-1:0] cal_register,
    input logic   [  SHOT_ADDR_W-1:0] shot_register
);

  // Wait states out of reset: a table access waits for its slot and two cycles of answer, a
  // shot log read for a free RAM cycle, and a register access not at all
  localparam int unsigned TABLE_WAITS = 20;
  localparam int unsigned SHOT_WAITS = 3;
  localparam int unsigned REGISTER_WAITS = 0;
  localparam int unsigned WAIT_W = 8;

  // CTRL out of reset: DECODER_EN set, FEEDBACK_EN and LEAK_VALUE clear
  localparam logic [2:0] CTRL_RESET_VALUE = 3'b100;

  logic                     setup;
  logic                     access_wait;
  logic                     table_word_addr;
  logic                     shot_word_addr;
  logic [       WAIT_W-1:0] waits;
  logic [       WAIT_W-1:0] wait_limit;
  logic                     capture_lost;
  logic [       FLAG_W-1:0] flag_write;
  logic [       FLAG_W-1:0] flags_kept;
  logic [       FLAG_W-1:0] flags_q;
  logic [       FLAG_W-1:0] events_q;
  logic                     irq_expected;
  logic                     was_reset;
  logic                     started;
  logic [      COUNT_W-1:0] event_q               [COUNTERS];

  logic                     setup_seen;
  logic [CAL_ADDR_BITS-1:0] cal_setup;
  logic [  SHOT_ADDR_W-1:0] shot_setup;
  logic [CAL_ADDR_BITS-1:0] cal_expected;
  logic [  SHOT_ADDR_W-1:0] shot_expected;
  logic                     cal_expected_in_table;

  // The first edge compares against start-up values, so we skip it. The flag is a checker
  // variable set up by the initial block and is never part of the design.
  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  assign setup = psel && !penable;
  assign access_wait = psel && penable && !pready;
  assign table_word_addr = (word_addr == REG_CAL_DATA[APB_ADDR_W-1:2]);
  assign shot_word_addr = !pwrite && ((word_addr == REG_SHOT_IQ[APB_ADDR_W-1:2])
      || (word_addr == REG_SHOT_STATE[APB_ADDR_W-1:2]));

  // Wait states of the transfer in its access phase. A transfer that met reset lost its first
  // capture, which costs it one more.
  always_ff @(posedge clk) begin
    if (!rst_n || !access_wait) begin
      waits <= '0;
    end else begin
      waits <= waits + 1'b1;
    end
    if (!rst_n && psel) begin
      capture_lost <= 1'b1;
    end else if (!psel || pready) begin
      capture_lost <= 1'b0;
    end
  end

  assign wait_limit = (table_word_addr ? WAIT_W'(TABLE_WAITS) :
      shot_word_addr ? WAIT_W'(SHOT_WAITS) : WAIT_W'(REGISTER_WAITS)) + WAIT_W'(capture_lost);

  // CAL_ADDR and SHOT_ADDR as they were in the setup cycle of the open transfer. The copy is
  // never reset, because a transfer held over a core reset keeps the address of its setup.
  initial setup_seen = 1'b0;

  always @(posedge clk) begin
    if (setup) begin
      setup_seen <= 1'b1;
      cal_setup  <= cal_register;
      shot_setup <= shot_register;
    end
  end

  assign cal_expected = setup ? cal_register : cal_setup;
  assign shot_expected = setup ? shot_register : shot_setup;
  assign cal_expected_in_table = (cal_expected[CAL_ADDR_BITS-1] == 1'(KIND_DATA)) ?
      (cal_expected[CAL_WORD_W+:QUBIT_W] < QUBIT_W'(DATA_QUBITS)) :
      (cal_expected[CAL_WORD_W+:QUBIT_W] < QUBIT_W'(MEASURE_QUBITS));

  // Flags cleared by a write in the previous cycle, with the byte lanes applied
  always_comb begin
    flag_write = '0;
    if (psel && penable && pready && pwrite && word_addr == REG_FLAGS[APB_ADDR_W-1:2]) begin
      for (int unsigned index = 0; index < FLAG_W; index++) begin
        flag_write[index] = pwdata[index] && pstrb[index/8];
      end
    end
  end

  always_ff @(posedge clk) begin
    event_q      <= counter_event;
    was_reset    <= !rst_n;
    flags_q      <= flags;
    flags_kept   <= flags & ~flag_write;
    events_q     <= flag_events;
    irq_expected <= |(flags & irq_enable);
  end

  // Requester side
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);
  a_access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> psel && penable);

  // Response
  a_outputs_in_reset :
  assert property (@(posedge clk) started && was_reset |->
                   !pready && !pslverr && (prdata == '0) && !irq);
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);
  a_single_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);
  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> prdata == '0);
  a_data_only_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(pready && !pwrite) |-> prdata == '0);
  a_register_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   setup && !table_word_addr && !shot_word_addr |=> pready);
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) access_wait |-> waits < wait_limit);

  // Memory requests hold, unchanged, until done
  a_table_request_in_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) table_request |-> psel);
  a_table_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) table_request && !table_done |=>
                   table_request && $stable(
      {table_write, table_kind, table_qubit, table_word, table_wdata, table_wmask}
  ));
  a_table_done_requested :
  assert property (@(posedge clk) disable iff (!rst_n) table_done |-> table_request);
  a_shot_request_in_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) shot_request |-> psel);
  a_shot_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) shot_request && !shot_done |=>
                   shot_request && $stable(
      {shot_read_state, shot_addr}
  ));
  a_shot_done_requested :
  assert property (@(posedge clk) disable iff (!rst_n) shot_done |-> shot_request);
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(table_request && shot_request));
  a_no_request_in_reset :
  assert property (@(posedge clk) started && !rst_n |-> !table_request && !shot_request);

  // Memory requests address the word of the setup cycle, also after a core reset
  a_table_address_of_setup :
  assert property (@(posedge clk) started && table_request |->
                   setup_seen && table_word == cal_expected[CAL_WORD_W-1:0]
                   && table_qubit == cal_expected[CAL_WORD_W+:QUBIT_W]
                   && table_kind == kind_e'(cal_expected[CAL_ADDR_BITS-1]));
  a_table_address_in_table :
  assert property (@(posedge clk) started && table_request |-> cal_expected_in_table);
  a_shot_address_of_setup :
  assert property (@(posedge clk) started && shot_request |->
                   setup_seen && shot_addr == shot_expected);

  // Flags: an event sets its flag, which then holds until a write clears it
  a_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) (flags & events_q) == events_q);
  a_flags_held :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset)
                   (flags & flags_kept) == flags_kept);
  a_flags_set_by_events :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset)
                   (flags & ~flags_q & ~events_q) == '0);

  // A counter cleared in the cycle of an event holds that cycle's count
  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    a_clear_keeps_event :
    assert property (@(posedge clk) disable iff (!rst_n)
                     counter_clear[index] |=> counter[index] == COUNTER_W'(event_q[index]));
  end

  a_ctrl_reset :
  assert property (@(posedge clk) started && was_reset |-> ctrl == CTRL_RESET_VALUE);

  // Interrupt, one cycle behind the registers
  a_irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) irq == irq_expected);

endmodule

bind ufd_rdo_regs ufd_rdo_regs_checker #(
    .COUNTERS     (COUNTERS),
    .CAL_ADDR_BITS(CAL_ADDR_BITS)
) u_regs_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .word_addr      (paddr[APB_ADDR_W-1:2]),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .prdata         (prdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .irq            (irq),
    .ctrl           (ctrl),
    .counter        (counter),
    .counter_event  (counter_event),
    .counter_clear  (counter_clear),
    .flags          (flags),
    .flag_events    (flag_events),
    .irq_enable     (irq_enable),
    .table_request  (table_bus.request),
    .table_done     (table_bus.done),
    .table_write    (table_bus.write),
    .table_kind     (table_bus.kind),
    .table_qubit    (table_bus.qubit),
    .table_word     (table_bus.word),
    .table_wdata    (table_bus.wdata),
    .table_wmask    (table_bus.wmask),
    .shot_request   (shot.request),
    .shot_done      (shot.done),
    .shot_read_state(shot.read_state),
    .shot_addr      (shot.addr),
    .cal_register   (cal_addr),
    .shot_register  (shot_addr)
);
