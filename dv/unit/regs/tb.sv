// Register block against a cycle model of the register table
// The register model updates its state with blocking assignments in a clocked block, and many
// transfers discard their read data
// verilator lint_off BLKSEQ
// verilator lint_off UNUSEDSIGNAL
module tb;
  import ufd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned EVENTS = 6;
  localparam int unsigned MAPPED_WORDS = 14;
  localparam int unsigned MAX_WAITS = 8;

  // Event bits in counter order (ROUNDS, WINDOWS, OVERFLOWS, FRAMING_ERRS, ...)
  localparam int unsigned EV_ROUND = 0;
  localparam int unsigned EV_WINDOW = 1;
  localparam int unsigned EV_OVERFLOW = 2;
  localparam int unsigned EV_FRAMING = 3;
  localparam int unsigned EV_SEQUENCE = 4;
  localparam int unsigned EV_CAPACITY = 5;

  // Register table
  localparam logic [7:0] OFF_ID = 8'h00;
  localparam logic [7:0] OFF_CTRL = 8'h04;
  localparam logic [7:0] OFF_STATUS = 8'h08;
  localparam logic [7:0] OFF_ERR_FLAGS = 8'h0C;
  localparam logic [7:0] OFF_ERR_ENABLE = 8'h10;
  localparam logic [7:0] OFF_BACKLOG_HWM = 8'h14;
  localparam logic [7:0] OFF_LATENCY_HWM = 8'h18;
  localparam logic [7:0] OFF_LATENCY_LAST = 8'h1C;
  localparam logic [7:0] OFF_ROUNDS = 8'h20;
  localparam logic [7:0] OFF_WINDOWS = 8'h24;
  localparam logic [7:0] OFF_OVERFLOWS = 8'h28;
  localparam logic [7:0] OFF_FRAMING_ERRS = 8'h2C;
  localparam logic [7:0] OFF_SEQUENCE_ERRS = 8'h30;
  localparam logic [7:0] OFF_CAPACITY_ERRS = 8'h34;

  // Counter registers in event order
  localparam logic [7:0] COUNTER_OFFSETS[EVENTS] = '{
      OFF_ROUNDS,
      OFF_WINDOWS,
      OFF_OVERFLOWS,
      OFF_FRAMING_ERRS,
      OFF_SEQUENCE_ERRS,
      OFF_CAPACITY_ERRS
  };

  localparam logic [31:0] ID_VALUE = 32'h5546_0B01;
  localparam logic [31:0] CTRL_RESET = 32'h0000_012A;
  localparam logic [31:0] CTRL_FIELDS = 32'h0000_013F;
  localparam logic [31:0] FLAG_FIELDS = 32'h0000_000F;

  logic              clk;
  logic              rst_n;
  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [       7:0] paddr;
  logic [      31:0] pwdata;
  logic [       3:0] pstrb;
  logic [       2:0] pprot;
  logic [      31:0] prdata;
  logic              pready;
  logic              pslverr;
  logic              irq;
  cfg_t              cfg;
  logic              busy;
  logic              experiment_open;
  logic [       6:0] backlog;
  logic [       3:0] windows_waiting;
  logic [EVENTS-1:0] events;
  logic [      15:0] window_latency;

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
      .round_event    (events[EV_ROUND]),
      .window_event   (events[EV_WINDOW]),
      .window_latency (window_latency),
      .overflow_event (events[EV_OVERFLOW]),
      .framing_event  (events[EV_FRAMING]),
      .sequence_event (events[EV_SEQUENCE]),
      .capacity_event (events[EV_CAPACITY])
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned cycle;
  int unsigned errors;
  int unsigned reads_checked;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog: no end after %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Cycle model of the register table
  logic [31:0] m_ctrl;
  logic [31:0] m_flags;
  logic [31:0] m_enable;
  logic [31:0] m_backlog_hwm;
  logic [31:0] m_latency_hwm;
  logic [31:0] m_latency_last;
  logic [31:0] m_count        [EVENTS];
  logic        m_irq;

  // Response due in the next cycle
  logic        m_valid;
  logic        m_ready;
  logic        m_error;
  logic [31:0] m_rdata;

  function automatic logic [31:0] lane_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic is_mapped(input logic [7:0] addr);
    return 32'(addr[7:2]) < MAPPED_WORDS;
  endfunction

  function automatic logic [31:0] status_word(input logic busy_now, input logic open_now,
                                              input logic [6:0] backlog_now,
                                              input logic [3:0] waiting_now);
    return {12'd0, waiting_now, 1'b0, backlog_now, 6'd0, open_now, busy_now};
  endfunction

  // LATENCY_LAST follows the latency input, which moves only with a window event
  function automatic logic [31:0] model_read(input logic [7:0] addr);
    case ({
      addr[7:2], 2'b00
    })
      OFF_ID: return ID_VALUE;
      OFF_CTRL: return m_ctrl;
      OFF_STATUS: return status_word(busy, experiment_open, backlog, windows_waiting);
      OFF_ERR_FLAGS: return m_flags;
      OFF_ERR_ENABLE: return m_enable;
      OFF_BACKLOG_HWM: return m_backlog_hwm;
      OFF_LATENCY_HWM: return m_latency_hwm;
      OFF_LATENCY_LAST: return events[EV_WINDOW] ? 32'(window_latency) : m_latency_last;
      OFF_ROUNDS: return m_count[EV_ROUND];
      OFF_WINDOWS: return m_count[EV_WINDOW];
      OFF_OVERFLOWS: return m_count[EV_OVERFLOW];
      OFF_FRAMING_ERRS: return m_count[EV_FRAMING];
      OFF_SEQUENCE_ERRS: return m_count[EV_SEQUENCE];
      OFF_CAPACITY_ERRS: return m_count[EV_CAPACITY];
      default: return 32'd0;
    endcase
  endfunction

  function automatic logic [31:0] cfg_word(input cfg_t value);
    return {
      23'd0, value.predecoder_en, 2'd0, value.weight_bound, value.weight_time, value.weight_space
    };
  endfunction

  // Compare, then advance the model by one cycle
  always @(posedge clk) begin
    logic        access;
    logic        done;
    logic        capture;
    logic        write;
    logic [31:0] mask;
    logic [ 3:0] flag_events;
    logic [15:0] latency_now;

    access = psel && penable;
    done   = access && m_ready;

    // Flops start random, so checks begin after the first reset edge. The response and irq are
    // low in every reset cycle.
    if (m_valid) begin
      if (pready !== (rst_n && m_ready)) begin
        fail($sformatf("PREADY %b, expected %b", pready, rst_n && m_ready));
      end
      if (pslverr !== (rst_n && m_error)) begin
        fail($sformatf("PSLVERR %b at address %h, expected %b", pslverr, paddr,
                       rst_n && m_error));
      end
      if (prdata !== (rst_n ? m_rdata : 32'd0)) begin
        fail($sformatf("PRDATA %h at address %h, expected %h", prdata, paddr,
                       rst_n ? m_rdata : 32'd0));
      end
      if (irq !== (rst_n && m_irq)) fail($sformatf("irq %b, expected %b", irq, rst_n && m_irq));
      if (cfg_word(cfg) !== m_ctrl) begin
        fail($sformatf("cfg %h, expected %h", cfg_word(cfg), m_ctrl));
      end
      if (done && !pwrite) reads_checked++;
    end

    if (!rst_n) begin
      m_ctrl         = CTRL_RESET;
      m_flags        = '0;
      m_enable       = '0;
      m_backlog_hwm  = '0;
      m_latency_hwm  = '0;
      m_latency_last = '0;
      for (int i = 0; i < EVENTS; i++) m_count[i] = '0;
      m_irq   = 1'b0;
      m_valid = 1'b1;
      m_ready = 1'b0;
      m_error = 1'b0;
      m_rdata = '0;
    end else begin
      // The response is taken from the registers as they are in the setup cycle, or in the
      // first access cycle when the setup phase fell in reset
      capture = psel && (!penable || !m_ready);
      m_ready = capture;
      m_error = capture && !is_mapped(paddr);
      m_rdata = (capture && !pwrite) ? model_read(paddr) : 32'd0;

      // Registers update from the values of this cycle
      write = done && pwrite;
      m_irq = |(m_flags & m_enable);
      mask = lane_mask(pstrb);
      flag_events = {
        events[EV_CAPACITY], events[EV_SEQUENCE], events[EV_FRAMING], events[EV_OVERFLOW]
      };
      latency_now = events[EV_WINDOW] ? window_latency : m_latency_last[15:0];

      if (write && is_mapped(paddr)) begin
        case ({
          paddr[7:2], 2'b00
        })
          OFF_CTRL: m_ctrl = (m_ctrl & ~(mask & CTRL_FIELDS)) | (pwdata & mask & CTRL_FIELDS);
          OFF_ERR_ENABLE:
          m_enable = (m_enable & ~(mask & FLAG_FIELDS)) | (pwdata & mask & FLAG_FIELDS);
          OFF_ERR_FLAGS: m_flags = m_flags & ~(pwdata & mask & FLAG_FIELDS);
          default: ;
        endcase
      end
      m_flags = m_flags | 32'(flag_events);

      for (int i = 0; i < EVENTS; i++) begin
        if (write && {paddr[7:2], 2'b00} == OFF_ROUNDS + 8'(4 * i)) m_count[i] = 32'(events[i]);
        else m_count[i] = m_count[i] + 32'(events[i]);
      end

      if (write && {paddr[7:2], 2'b00} == OFF_BACKLOG_HWM) m_backlog_hwm = 32'(backlog);
      else if (32'(backlog) > m_backlog_hwm) m_backlog_hwm = 32'(backlog);

      if (write && {paddr[7:2], 2'b00} == OFF_LATENCY_HWM) m_latency_hwm = 32'(latency_now);
      else if (events[EV_WINDOW] && 32'(window_latency) > m_latency_hwm) begin
        m_latency_hwm = 32'(window_latency);
      end
      if (events[EV_WINDOW]) m_latency_last = 32'(window_latency);
    end
  end

  // Stimulus, all driven just after the falling edge
  int unsigned seed;
  int unsigned event_percent;
  int unsigned window_percent;
  logic        background;

  task automatic drive_background();
    if (background) begin
      for (int i = 0; i < EVENTS; i++) begin
        events[i] = ($urandom_range(99) < event_percent);
      end
      // The scheduler changes its latency register only with a window event
      events[EV_WINDOW] = ($urandom_range(99) < window_percent);
      if (events[EV_WINDOW]) begin
        window_latency = ($urandom_range(3) == 0) ? 16'($urandom_range(65535)) :
            16'($urandom_range(1500));
      end
      busy = 1'($urandom_range(1));
      experiment_open = 1'($urandom_range(1));
      windows_waiting = 4'($urandom_range(8));
      if ($urandom_range(1) == 1 && backlog < 7'd64) backlog = backlog + 1'b1;
      else if (backlog > 7'd0 && $urandom_range(2) == 0) backlog = backlog - 1'b1;
    end else begin
      events = '0;
    end
  endtask

  // The bus goes idle after a completed transfer unless a new setup phase follows
  logic completed;

  task automatic next_cycle();
    @(negedge clk);
    drive_background();
    if (completed) begin
      psel      = 1'b0;
      penable   = 1'b0;
      completed = 1'b0;
    end
  endtask

  task automatic apb_idle(input int unsigned cycles);
    repeat (cycles) begin
      next_cycle();
      psel    = 1'b0;
      penable = 1'b0;
      pwrite  = 1'($urandom_range(1));
      paddr   = 8'($urandom);
      pwdata  = $urandom;
      pstrb   = 4'($urandom);
    end
  endtask

  // Input change for one cycle of a transfer. Pulse bits are raised on top of the background
  // for that cycle only, and the levels, when given, stay until changed again.
  typedef struct packed {
    logic [EVENTS-1:0] pulse;
    logic [15:0]       latency;
    logic              levels;
    logic              busy;
    logic              open;
    logic [6:0]        backlog;
    logic [3:0]        waiting;
  } change_t;

  function automatic change_t pulse_of(input logic [EVENTS-1:0] pulse);
    change_t change;
    change         = '0;
    change.pulse   = pulse;
    change.latency = window_latency;
    return change;
  endfunction

  function automatic change_t window_of(input logic [15:0] latency);
    change_t change;
    change         = pulse_of(EVENTS'(1 << EV_WINDOW));
    change.latency = latency;
    return change;
  endfunction

  function automatic change_t status_of(input logic busy_next, input logic open_next,
                                        input logic [6:0] backlog_next,
                                        input logic [3:0] waiting_next);
    change_t change;
    change         = pulse_of('0);
    change.levels  = 1'b1;
    change.busy    = busy_next;
    change.open    = open_next;
    change.backlog = backlog_next;
    change.waiting = waiting_next;
    return change;
  endfunction

  function automatic change_t backlog_of(input logic [6:0] backlog_next);
    return status_of(busy, experiment_open, backlog_next, windows_waiting);
  endfunction

  function automatic logic [EVENTS-1:0] flag_pulse(input int flag);
    return EVENTS'(1 << ((flag == 0) ? EV_OVERFLOW : EV_FRAMING + flag - 1));
  endfunction

  task automatic apply(input change_t change);
    events = events | change.pulse;
    if (change.pulse[EV_WINDOW]) window_latency = change.latency;
    if (change.levels) begin
      busy            = change.busy;
      experiment_open = change.open;
      backlog         = change.backlog;
      windows_waiting = change.waiting;
    end
  endtask

  // Transfer phases. PREADY comes from a flop, so it is stable when sampled after the
  // falling edge of an access cycle.
  task automatic setup_phase(input logic write, input logic [7:0] addr, input logic [31:0] data,
                             input logic [3:0] strb);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = strb;
    pprot   = 3'($urandom);
  endtask

  task automatic access_start();
    next_cycle();
    penable = 1'b1;
  endtask

  task automatic access_end(output logic [31:0] rdata, output logic error,
                            output int unsigned waits);
    waits = 0;
    while (pready !== 1'b1 && waits < MAX_WAITS) begin
      if (pslverr !== 1'b0 || prdata !== 32'd0) begin
        fail($sformatf("wait state with PSLVERR %b PRDATA %h", pslverr, prdata));
      end
      next_cycle();
      waits++;
    end
    if (pready !== 1'b1) fail($sformatf("no PREADY after %0d wait states", waits));
    rdata     = prdata;
    error     = pslverr;
    completed = 1'b1;
  endtask

  // One transfer with its setup phase in the current cycle
  task automatic transfer_changing(input logic write, input logic [7:0] addr,
                                   input logic [31:0] data, input logic [3:0] strb,
                                   input change_t setup_change, input change_t access_change,
                                   output logic [31:0] rdata, output logic error,
                                   output int unsigned waits);
    setup_phase(write, addr, data, strb);
    apply(setup_change);
    access_start();
    apply(access_change);
    access_end(rdata, error, waits);
  endtask

  task automatic transfer(input logic write, input logic [7:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, input logic [EVENTS-1:0] setup_events,
                          input logic [EVENTS-1:0] access_events, output logic [31:0] rdata,
                          output logic error, output int unsigned waits);
    transfer_changing(write, addr, data, strb, pulse_of(setup_events), pulse_of(access_events),
                      rdata, error, waits);
  endtask

  // One transfer in the next cycle, which must take no wait state
  task automatic apb(input logic write, input logic [7:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, input logic [EVENTS-1:0] setup_events,
                     input logic [EVENTS-1:0] access_events, output logic [31:0] rdata,
                     output logic error);
    int unsigned waits;
    next_cycle();
    transfer(write, addr, data, strb, setup_events, access_events, rdata, error, waits);
    if (waits != 0) fail($sformatf("%0d wait states at address %h", waits, addr));
  endtask

  task automatic read(input logic [7:0] addr, output logic [31:0] rdata);
    logic error;
    apb(1'b0, addr, $urandom, 4'($urandom), '0, '0, rdata, error);
  endtask

  task automatic write(input logic [7:0] addr, input logic [31:0] data, input logic [3:0] strb);
    logic [31:0] rdata;
    logic        error;
    apb(1'b1, addr, data, strb, '0, '0, rdata, error);
  endtask

  task automatic check_value(input logic [31:0] seen, input logic [31:0] expected,
                             input logic [7:0] addr, input string what);
    if (seen !== expected) begin
      fail($sformatf("%s: read %h at %h, expected %h", what, seen, addr, expected));
    end
  endtask

  task automatic expect_read(input logic [7:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] rdata;
    read(addr, rdata);
    check_value(rdata, expected, addr, what);
  endtask

  // Read with one input change in its setup cycle or in its access cycle
  task automatic read_with_change(input logic [7:0] addr, input logic in_access,
                                  input change_t change, output logic [31:0] rdata);
    logic        error;
    int unsigned waits;
    next_cycle();
    transfer_changing(1'b0, addr, $urandom, 4'($urandom), in_access ? pulse_of('0) : change,
                      in_access ? change : pulse_of('0), rdata, error, waits);
    if (waits != 0 || error !== 1'b0) begin
      fail($sformatf("read of %h: %0d wait states, PSLVERR %b", addr, waits, error));
    end
  endtask

  task automatic do_reset(input int unsigned cycles);
    next_cycle();
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (cycles) next_cycle();
    rst_n = 1'b1;
  endtask

  // A transfer with its setup phase in the last reset cycle. Each change applies to one cycle:
  // the setup cycle, the first cycle out of reset and the one after it.
  task automatic reset_then_transfer(input int unsigned cycles, input logic is_write,
                                     input logic [7:0] addr, input logic [31:0] data,
                                     input change_t setup_change, input change_t first_change,
                                     input change_t second_change, output logic [31:0] rdata,
                                     output logic error, output int unsigned waits);
    next_cycle();
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    repeat (cycles - 1) next_cycle();
    setup_phase(is_write, addr, data, 4'hF);
    apply(setup_change);
    access_start();
    rst_n = 1'b1;
    apply(first_change);
    if (pready === 1'b1) begin
      access_end(rdata, error, waits);
    end else begin
      if (pslverr !== 1'b0 || prdata !== 32'd0) begin
        fail($sformatf("wait state out of reset with PSLVERR %b PRDATA %h", pslverr, prdata));
      end
      next_cycle();
      apply(second_change);
      access_end(rdata, error, waits);
      waits++;
    end
  endtask

  // Directed tests
  task automatic test_reset_values();
    logic [31:0] expected[MAPPED_WORDS];
    background = 1'b0;
    expected = '{
        ID_VALUE,
        CTRL_RESET,
        32'd0,
        32'd0,
        32'd0,
        32'd0,
        32'd0,
        32'd0,
        32'd0,
        32'd0,
        32'd0,
        32'd0,
        32'd0,
        32'd0
    };
    for (int i = 0; i < MAPPED_WORDS; i++) begin
      expect_read(8'(4 * i), expected[i], "reset value");
    end
    if (cfg.weight_space !== 2'd2 || cfg.weight_time !== 2'd2 || cfg.weight_bound !== 2'd2 ||
        cfg.predecoder_en !== 1'b1) begin
      fail("cfg output not at its reset value");
    end

    // Dirty every register, reset again, and read back
    background = 1'b1;
    event_percent = 40;
    window_percent = 40;
    write(OFF_CTRL, 32'hFFFF_FFFF, 4'hF);
    write(OFF_ERR_ENABLE, 32'hFFFF_FFFF, 4'hF);
    apb_idle(50);
    background = 1'b0;
    backlog = '0;
    busy = 1'b0;
    experiment_open = 1'b0;
    windows_waiting = '0;
    do_reset(3);
    for (int i = 0; i < MAPPED_WORDS; i++) begin
      expect_read(8'(4 * i), expected[i], "value after a second reset");
    end

    // The first window after reset sets both latency registers
    next_cycle();
    apply(window_of(16'd1234));
    expect_read(OFF_LATENCY_LAST, 32'd1234, "latency of the first window after reset");
    expect_read(OFF_LATENCY_HWM, 32'd1234, "latency mark after the first window");
  endtask

  task automatic test_first_cycle();
    logic [31:0] rdata;
    logic        error;
    int unsigned waits;

    // Setup phase in the first cycle with rst_n high, no idle cycle before it
    background = 1'b0;
    do_reset(2);
    transfer(1'b0, OFF_ID, $urandom, 4'($urandom), '0, '0, rdata, error, waits);
    if (waits != 0 || rdata !== ID_VALUE || error !== 1'b0) begin
      fail($sformatf("first access after reset: %0d wait states, PSLVERR %b PRDATA %h", waits,
                     error, rdata));
    end

    // Same with a write, then a back-to-back read of it
    do_reset(1);
    transfer(1'b1, OFF_CTRL, 32'h0000_0015, 4'hF, '0, '0, rdata, error, waits);
    if (waits != 0) fail($sformatf("first write after reset took %0d wait states", waits));
    apb(1'b0, OFF_CTRL, 32'd0, 4'h0, '0, '0, rdata, error);
    if (rdata !== 32'h0000_0015) fail($sformatf("first write after reset read %h", rdata));
  endtask

  task automatic test_rw_strobes();
    logic [31:0] expected_ctrl;
    logic [31:0] expected_enable;
    logic [31:0] data;
    logic [ 3:0] strb;
    background = 1'b0;
    expected_ctrl = CTRL_RESET;
    expected_enable = '0;

    // Each lane alone, then random lanes
    for (int lane = 0; lane < 4; lane++) begin
      data = $urandom;
      write(OFF_CTRL, data, 4'(1 << lane));
      write(OFF_ERR_ENABLE, data, 4'(1 << lane));
      if (lane == 0) begin
        expected_ctrl[5:0]   = data[5:0];
        expected_enable[3:0] = data[3:0];
      end
      if (lane == 1) expected_ctrl[8] = data[8];
      expect_read(OFF_CTRL, expected_ctrl, "CTRL lane write");
      expect_read(OFF_ERR_ENABLE, expected_enable, "ERR_ENABLE lane write");
    end
    for (int i = 0; i < 200; i++) begin
      data = $urandom;
      strb = 4'($urandom);
      write(OFF_CTRL, data, strb);
      if (strb[0]) expected_ctrl[5:0] = data[5:0];
      if (strb[1]) expected_ctrl[8] = data[8];
      expect_read(OFF_CTRL, expected_ctrl, "CTRL random lanes");
      if (cfg_word(cfg) !== expected_ctrl) fail("cfg does not follow CTRL");
    end

    // Read-only registers ignore writes, with no error
    write(OFF_ID, 32'h0, 4'hF);
    write(OFF_STATUS, 32'hFFFF_FFFF, 4'hF);
    write(OFF_LATENCY_LAST, 32'hFFFF_FFFF, 4'hF);
    expect_read(OFF_ID, ID_VALUE, "ID after a write");
    expect_read(OFF_LATENCY_LAST, 32'd0, "LATENCY_LAST after a write");

    // STATUS fields and the ignored address bits
    busy = 1'b1;
    experiment_open = 1'b0;
    backlog = 7'd64;
    windows_waiting = 4'd8;
    expect_read(OFF_STATUS | 8'd3, 32'h0008_4001, "STATUS");
    busy = 1'b0;
    experiment_open = 1'b1;
    backlog = 7'd37;
    windows_waiting = 4'd5;
    expect_read(OFF_STATUS | 8'd1, 32'h0005_2502, "STATUS");
  endtask

  task automatic test_w1c();
    logic [31:0] rdata;
    logic        error;
    background = 1'b0;

    // Each flag from its own event
    for (int flag = 0; flag < 4; flag++) begin
      apb(1'b0, OFF_ID, 32'd0, 4'h0, '0, flag_pulse(flag), rdata, error);
      expect_read(OFF_ERR_FLAGS, 32'(1 << flag), "flag from its event");
      write(OFF_ERR_FLAGS, 32'hFFFF_FFF0 | 32'(~(1 << flag) & 4'hF), 4'hF);
      expect_read(OFF_ERR_FLAGS, 32'(1 << flag), "write of 0 keeps the flag");
      write(OFF_ERR_FLAGS, 32'(1 << flag), 4'hE);
      expect_read(OFF_ERR_FLAGS, 32'(1 << flag), "clear without lane 0 keeps the flag");
      write(OFF_ERR_FLAGS, 32'(1 << flag), 4'h1);
      expect_read(OFF_ERR_FLAGS, 32'd0, "write of 1 clears");
    end

    // Set wins over a clear in the same cycle
    apb(1'b0, OFF_ID, 32'd0, 4'h0, '0, 6'b111100, rdata, error);
    expect_read(OFF_ERR_FLAGS, 32'hF, "all flags");
    apb(1'b1, OFF_ERR_FLAGS, 32'hF, 4'hF, '0, 6'b001000, rdata, error);
    expect_read(OFF_ERR_FLAGS, 32'h2, "framing event during its clear");
    apb(1'b1, OFF_ERR_FLAGS, 32'hF, 4'hF, '0, 6'b110100, rdata, error);
    expect_read(OFF_ERR_FLAGS, 32'hD, "three events during a clear");
    write(OFF_ERR_FLAGS, 32'hF, 4'h1);
    expect_read(OFF_ERR_FLAGS, 32'h0, "clear all");
  endtask

  task automatic test_rc_counters();
    logic [31:0] rdata;
    logic        error;
    background = 1'b0;

    for (int i = 0; i < EVENTS; i++) begin
      int unsigned count;
      count = $urandom_range(20, 5);
      for (int n = 0; n < count; n++) begin
        next_cycle();
        events[i] = 1'b1;
      end
      expect_read(COUNTER_OFFSETS[i], count, "counter");

      // Any write clears, whatever the data and lanes
      write(COUNTER_OFFSETS[i], $urandom, 4'h0);
      expect_read(COUNTER_OFFSETS[i], 32'd0, "counter after a clear");

      // A clear in the cycle of an event leaves 1
      apb(1'b1, COUNTER_OFFSETS[i], 32'hFFFF_FFFF, 4'hF, '0, 6'(1 << i), rdata, error);
      expect_read(COUNTER_OFFSETS[i], 32'd1, "counter cleared in the cycle of an event");
    end

    // Wrap from all ones. The counter is forced there because 2^32 events would take too long.
    next_cycle();
    force u_regs.counter[0] = 32'hFFFF_FFFF;
    next_cycle();
    release u_regs.counter[0];
    m_count[EV_ROUND] = 32'hFFFF_FFFF;
    next_cycle();
    events[EV_ROUND] = 1'b1;
    expect_read(OFF_ROUNDS, 32'd0, "counter wrap");

    // Backlog high-water mark and its clear to the current backlog
    backlog = 7'd10;
    apb_idle(2);
    backlog = 7'd50;
    apb_idle(1);
    backlog = 7'd20;
    expect_read(OFF_BACKLOG_HWM, 32'd50, "backlog mark");
    write(OFF_BACKLOG_HWM, 32'd0, 4'h0);
    expect_read(OFF_BACKLOG_HWM, 32'd20, "backlog mark cleared to the backlog");
    backlog = 7'd64;
    apb_idle(1);
    backlog = 7'd0;
    expect_read(OFF_BACKLOG_HWM, 32'd64, "backlog mark at a full store");

    // Latency marks
    next_cycle();
    apply(window_of(16'd700));
    next_cycle();
    apply(window_of(16'd300));
    next_cycle();
    expect_read(OFF_LATENCY_HWM, 32'd700, "latency mark");
    expect_read(OFF_LATENCY_LAST, 32'd300, "last latency");
    write(OFF_LATENCY_HWM, 32'd0, 4'hF);
    expect_read(OFF_LATENCY_HWM, 32'd300, "latency mark cleared to the last latency");

    // A clear in the cycle of a window, which brings its new latency with it
    begin
      int unsigned waits;
      next_cycle();
      transfer_changing(1'b1, OFF_LATENCY_HWM, 32'd0, 4'hF, pulse_of('0), window_of(16'd65535),
                        rdata, error, waits);
    end
    expect_read(OFF_LATENCY_HWM, 32'd65535, "latency mark cleared in the cycle of a window");
    expect_read(OFF_LATENCY_LAST, 32'd65535, "saturated latency");
  endtask

  task automatic test_slverr();
    logic [31:0] rdata;
    logic        error;
    logic [31:0] saved [MAPPED_WORDS];
    background = 1'b0;
    write(OFF_CTRL, 32'h0000_0031, 4'hF);
    write(OFF_ERR_ENABLE, 32'h0000_0005, 4'hF);
    apb(1'b0, OFF_ID, 32'd0, 4'h0, '0, 6'b111111, rdata, error);
    for (int i = 0; i < MAPPED_WORDS; i++) read(8'(4 * i), saved[i]);

    for (int word = MAPPED_WORDS; word < 64; word++) begin
      apb(1'b0, 8'(4 * word + $urandom_range(3)), 32'd0, 4'h0, '0, '0, rdata, error);
      if (error !== 1'b1 || rdata !== 32'd0) begin
        fail($sformatf("unmapped read of word %0d: PSLVERR %b data %h", word, error, rdata));
      end
      apb(1'b1, 8'(4 * word), 32'hFFFF_FFFF, 4'hF, '0, '0, rdata, error);
      if (error !== 1'b1) fail($sformatf("unmapped write of word %0d without PSLVERR", word));
    end
    for (int i = 0; i < MAPPED_WORDS; i++) begin
      expect_read(8'(4 * i), saved[i], "register after unmapped accesses");
    end

    // Mapped accesses never raise PSLVERR
    for (int i = 0; i < MAPPED_WORDS; i++) begin
      apb(1'b0, 8'(4 * i), 32'd0, 4'h0, '0, '0, rdata, error);
      if (error !== 1'b0) fail($sformatf("PSLVERR on mapped word %0d", i));
    end
  endtask

  task automatic test_irq();
    logic [31:0] rdata;
    logic        error;
    background = 1'b0;
    for (int flag = 0; flag < 4; flag++) begin
      write(OFF_ERR_ENABLE, 32'hF & ~32'(1 << flag), 4'h1);
      apb(1'b0, OFF_ID, 32'd0, 4'h0, '0, flag_pulse(flag), rdata, error);
      apb_idle(2);
      if (irq !== 1'b0) fail($sformatf("irq with flag %0d disabled", flag));

      // The enable lands at the end of the access phase and irq follows one cycle later
      write(OFF_ERR_ENABLE, 32'(1 << flag), 4'h1);
      next_cycle();
      if (irq !== 1'b0) fail("irq in the cycle after the enable write");
      next_cycle();
      if (irq !== 1'b1) fail($sformatf("no irq from flag %0d", flag));
      write(OFF_ERR_FLAGS, 32'(1 << flag), 4'h1);
      apb_idle(2);
      if (irq !== 1'b0) fail($sformatf("irq stays after flag %0d is cleared", flag));
    end
  endtask

  // Reads whose source changes in the setup cycle and in the access cycle. Counters, flags and
  // marks take an event at the end of its cycle, so neither change is seen until the next
  // read. STATUS and LATENCY_LAST show their inputs as they are in the setup cycle.
  task automatic test_read_timing();
    logic [31:0] rdata;
    background = 1'b0;

    // Counters
    for (int i = 0; i < EVENTS; i++) begin
      write(COUNTER_OFFSETS[i], 32'd0, 4'hF);
      read_with_change(COUNTER_OFFSETS[i], 1'b0, pulse_of(EVENTS'(1 << i)), rdata);
      check_value(rdata, 32'd0, COUNTER_OFFSETS[i], "counter step in the setup cycle");
      expect_read(COUNTER_OFFSETS[i], 32'd1, "counter after a step in the setup cycle");
      read_with_change(COUNTER_OFFSETS[i], 1'b1, pulse_of(EVENTS'(1 << i)), rdata);
      check_value(rdata, 32'd1, COUNTER_OFFSETS[i], "counter step in the access cycle");
      expect_read(COUNTER_OFFSETS[i], 32'd2, "counter after a step in the access cycle");
    end

    // Error flags
    for (int flag = 0; flag < 4; flag++) begin
      for (int in_access = 0; in_access < 2; in_access++) begin
        write(OFF_ERR_FLAGS, 32'hF, 4'h1);
        read_with_change(OFF_ERR_FLAGS, in_access != 0, pulse_of(flag_pulse(flag)), rdata);
        check_value(rdata, 32'd0, OFF_ERR_FLAGS,
                    (in_access != 0) ? "flag set in the access cycle" : "flag set in the setup cycle");
        expect_read(OFF_ERR_FLAGS, 32'(1 << flag), "flag after its event");
      end
    end
    write(OFF_ERR_FLAGS, 32'hF, 4'h1);

    // Backlog mark
    backlog = 7'd5;
    write(OFF_BACKLOG_HWM, 32'd0, 4'h0);
    read_with_change(OFF_BACKLOG_HWM, 1'b0, backlog_of(7'd30), rdata);
    check_value(rdata, 32'd5, OFF_BACKLOG_HWM, "backlog mark rising in the setup cycle");
    expect_read(OFF_BACKLOG_HWM, 32'd30, "backlog mark after the setup cycle");
    read_with_change(OFF_BACKLOG_HWM, 1'b1, backlog_of(7'd40), rdata);
    check_value(rdata, 32'd30, OFF_BACKLOG_HWM, "backlog mark rising in the access cycle");
    expect_read(OFF_BACKLOG_HWM, 32'd40, "backlog mark after the access cycle");

    // Latency mark
    next_cycle();
    apply(window_of(16'd100));
    write(OFF_LATENCY_HWM, 32'd0, 4'h0);
    read_with_change(OFF_LATENCY_HWM, 1'b0, window_of(16'd500), rdata);
    check_value(rdata, 32'd100, OFF_LATENCY_HWM, "latency mark rising in the setup cycle");
    expect_read(OFF_LATENCY_HWM, 32'd500, "latency mark after the setup cycle");
    read_with_change(OFF_LATENCY_HWM, 1'b1, window_of(16'd900), rdata);
    check_value(rdata, 32'd500, OFF_LATENCY_HWM, "latency mark rising in the access cycle");
    expect_read(OFF_LATENCY_HWM, 32'd900, "latency mark after the access cycle");

    // The latency input arrives a cycle after the hand-off that LATENCY_LAST shows, so a window
    // event in the setup cycle is already in the register of that cycle
    read_with_change(OFF_LATENCY_LAST, 1'b0, window_of(16'd1200), rdata);
    check_value(rdata, 32'd1200, OFF_LATENCY_LAST, "latency arriving in the setup cycle");
    expect_read(OFF_LATENCY_LAST, 32'd1200, "latency after the setup cycle");
    read_with_change(OFF_LATENCY_LAST, 1'b1, window_of(16'd1500), rdata);
    check_value(rdata, 32'd1200, OFF_LATENCY_LAST, "latency arriving in the access cycle");
    expect_read(OFF_LATENCY_LAST, 32'd1500, "latency after the access cycle");

    // STATUS
    busy = 1'b0;
    experiment_open = 1'b0;
    backlog = 7'd3;
    windows_waiting = 4'd1;
    read_with_change(OFF_STATUS, 1'b0, status_of(1'b1, 1'b1, 7'd20, 4'd4), rdata);
    check_value(rdata, 32'h0004_1403, OFF_STATUS, "STATUS changing in the setup cycle");
    expect_read(OFF_STATUS, 32'h0004_1403, "STATUS after the setup cycle");
    read_with_change(OFF_STATUS, 1'b1, status_of(1'b0, 1'b1, 7'd55, 4'd7), rdata);
    check_value(rdata, 32'h0004_1403, OFF_STATUS, "STATUS changing in the access cycle");
    expect_read(OFF_STATUS, 32'h0007_3702, "STATUS after the access cycle");
  endtask

  // First access after reset, with its setup phase in the last reset cycle and in the first
  // cycle out of reset
  task automatic test_first_access();
    logic [31:0] rdata;
    logic        error;
    int unsigned waits;
    change_t     none;
    background = 1'b0;
    none = pulse_of('0);

    for (int cycles = 1; cycles <= 3; cycles += 2) begin
      // Setup phase in reset. The response is taken in the wait cycle, so a round there is
      // counted only by the next read, and one in the reset cycle is lost.
      reset_then_transfer(cycles, 1'b0, OFF_ROUNDS, $urandom, pulse_of(6'(1 << EV_ROUND)),
                          pulse_of(6'(1 << EV_ROUND)), pulse_of(6'(1 << EV_ROUND)), rdata, error,
                          waits);
      if (waits != 1 || error !== 1'b0) begin
        fail($sformatf("read from reset: %0d wait states, PSLVERR %b", waits, error));
      end
      check_value(rdata, 32'd0, OFF_ROUNDS, "ROUNDS read from reset");
      expect_read(OFF_ROUNDS, 32'd2, "rounds of the wait and completing cycles");

      reset_then_transfer(cycles, 1'b0, OFF_STATUS, $urandom, status_of(1'b1, 1'b0, 7'd9, 4'd2),
                          status_of(1'b0, 1'b1, 7'd33, 4'd6), status_of(1'b1, 1'b1, 7'd60, 4'd8),
                          rdata, error, waits);
      if (waits != 1) fail($sformatf("STATUS read from reset: %0d wait states", waits));
      check_value(rdata, 32'h0006_2102, OFF_STATUS, "STATUS read from reset");

      reset_then_transfer(cycles, 1'b0, OFF_ID, $urandom, none, none, none, rdata, error, waits);
      if (waits != 1) fail($sformatf("ID read from reset: %0d wait states", waits));
      check_value(rdata, ID_VALUE, OFF_ID, "ID read from reset");

      reset_then_transfer(cycles, 1'b0, 8'hC4, $urandom, none, none, none, rdata, error, waits);
      if (waits != 1 || error !== 1'b1 || rdata !== 32'd0) begin
        fail($sformatf("unmapped read from reset: %0d wait states, PSLVERR %b PRDATA %h", waits,
                       error, rdata));
      end

      reset_then_transfer(cycles, 1'b1, OFF_CTRL, 32'h0000_001D, none, none, none, rdata, error,
                          waits);
      if (waits != 1 || error !== 1'b0) begin
        fail($sformatf("write from reset: %0d wait states, PSLVERR %b", waits, error));
      end
      expect_read(OFF_CTRL, 32'h0000_001D, "CTRL written from reset");

      // Setup phase in the first cycle out of reset
      do_reset(cycles);
      transfer_changing(1'b0, OFF_ROUNDS, $urandom, 4'hF, pulse_of(6'(1 << EV_ROUND)),
                        pulse_of(6'(1 << EV_ROUND)), rdata, error, waits);
      if (waits != 0) fail($sformatf("read out of reset: %0d wait states", waits));
      check_value(rdata, 32'd0, OFF_ROUNDS, "ROUNDS read out of reset");
      expect_read(OFF_ROUNDS, 32'd2, "rounds of the setup and access cycles");

      do_reset(cycles);
      transfer_changing(1'b0, OFF_STATUS, $urandom, 4'hF, status_of(1'b1, 1'b0, 7'd9, 4'd2),
                        status_of(1'b0, 1'b1, 7'd33, 4'd6), rdata, error, waits);
      if (waits != 0) fail($sformatf("STATUS read out of reset: %0d wait states", waits));
      check_value(rdata, 32'h0002_0901, OFF_STATUS, "STATUS read out of reset");

      do_reset(cycles);
      transfer(1'b0, OFF_LATENCY_HWM, $urandom, 4'hF, '0, '0, rdata, error, waits);
      if (waits != 0) fail($sformatf("mark read out of reset: %0d wait states", waits));
      check_value(rdata, 32'd0, OFF_LATENCY_HWM, "LATENCY_HWM read out of reset");
    end
  endtask

  // Transfers with no idle cycle between them
  task automatic test_back_to_back();
    logic [31:0] rdata;
    logic        error;
    int unsigned start;
    background = 1'b0;

    // Clear of an RC register, then its read
    for (int i = 0; i < EVENTS; i++) begin
      repeat (3) begin
        next_cycle();
        events[i] = 1'b1;
      end
      start = cycle;
      write(COUNTER_OFFSETS[i], $urandom, 4'($urandom));
      expect_read(COUNTER_OFFSETS[i], 32'd0, "counter read straight after its clear");
      apb(1'b1, COUNTER_OFFSETS[i], $urandom, 4'($urandom), '0, EVENTS'(1 << i), rdata, error);
      expect_read(COUNTER_OFFSETS[i], 32'd1, "counter read straight after a clear with an event");
      write(COUNTER_OFFSETS[i], $urandom, 4'($urandom));
      apb(1'b0, COUNTER_OFFSETS[i], $urandom, 4'($urandom), EVENTS'(1 << i), '0, rdata, error);
      check_value(rdata, 32'd0, COUNTER_OFFSETS[i], "counter event in the setup cycle after a clear");
      expect_read(COUNTER_OFFSETS[i], 32'd1, "counter after that event");
      if (cycle - start != 14) fail($sformatf("%0d cycles for seven transfers", cycle - start));
    end

    backlog = 7'd50;
    apb_idle(1);
    backlog = 7'd12;
    expect_read(OFF_BACKLOG_HWM, 32'd50, "backlog mark before its clear");
    write(OFF_BACKLOG_HWM, $urandom, 4'($urandom));
    expect_read(OFF_BACKLOG_HWM, 32'd12, "backlog mark read straight after its clear");

    next_cycle();
    apply(window_of(16'd800));
    next_cycle();
    apply(window_of(16'd250));
    expect_read(OFF_LATENCY_HWM, 32'd800, "latency mark before its clear");
    write(OFF_LATENCY_HWM, $urandom, 4'($urandom));
    expect_read(OFF_LATENCY_HWM, 32'd250, "latency mark read straight after its clear");

    // RW and W1C registers
    write(OFF_CTRL, 32'h0000_0116, 4'hF);
    expect_read(OFF_CTRL, 32'h0000_0116, "CTRL read straight after its write");
    write(OFF_ERR_ENABLE, 32'h0000_000A, 4'hF);
    expect_read(OFF_ERR_ENABLE, 32'h0000_000A, "ERR_ENABLE read straight after its write");
    apb(1'b0, OFF_ID, 32'd0, 4'h0, '0, 6'b111100, rdata, error);
    write(OFF_ERR_FLAGS, 32'h0000_0005, 4'h1);
    expect_read(OFF_ERR_FLAGS, 32'h0000_000A, "flags read straight after a clear");

    // A burst of random transfers, every read checked by the model
    start = cycle;
    for (int n = 0; n < 500; n++) begin
      apb(1'($urandom_range(1)), 8'($urandom_range(63) << 2), $urandom, 4'($urandom),
          6'($urandom) & 6'($urandom), 6'($urandom) & 6'($urandom), rdata, error);
    end
    if (cycle - start != 1000) fail($sformatf("%0d cycles for 500 transfers", cycle - start));
  endtask

  // The software header against the register table and the block itself
  import "DPI-C" function int unsigned ufd_header_offset(input int index);
  import "DPI-C" function int unsigned ufd_header_reset(input int index);
  import "DPI-C" function int unsigned ufd_header_mask(input int index);
  import "DPI-C" function int unsigned ufd_header_shift(input int index);
  import "DPI-C" function int unsigned ufd_header_extra(input int index);

  function automatic int unsigned header_field(input logic [31:0] word, input int index);
    return (word & ufd_header_mask(index)) >> ufd_header_shift(index);
  endfunction

  task automatic test_header();
    logic [31:0] rdata;
    logic        error;
    logic [31:0] union_mask;
    background = 1'b0;

    for (int i = 0; i < MAPPED_WORDS; i++) begin
      if (ufd_header_offset(i) != 4 * i) begin
        fail($sformatf("header offset %h for register %0d", ufd_header_offset(i), i));
      end
      expect_read(8'(ufd_header_offset(i)), ufd_header_reset(i), "header reset value");
    end

    // CTRL fields land on the configuration output
    for (int n = 0; n < 20; n++) begin
      write(OFF_CTRL, $urandom, 4'hF);
      read(OFF_CTRL, rdata);
      if (header_field(
              rdata, 0
          ) != 32'(cfg.weight_space) || header_field(
              rdata, 1
          ) != 32'(cfg.weight_time) || header_field(
              rdata, 2
          ) != 32'(cfg.weight_bound) || header_field(
              rdata, 3
          ) != 32'(cfg.predecoder_en)) begin
        fail($sformatf("header CTRL fields disagree with the block for %h", rdata));
      end
    end
    union_mask = 0;
    for (int f = 0; f < 4; f++) union_mask |= ufd_header_mask(f);
    if (union_mask != CTRL_FIELDS) fail($sformatf("header CTRL masks cover %h", union_mask));

    // STATUS fields
    for (int n = 0; n < 20; n++) begin
      busy = 1'($urandom);
      experiment_open = 1'($urandom);
      backlog = 7'($urandom_range(64));
      windows_waiting = 4'($urandom_range(8));
      read(OFF_STATUS, rdata);
      if (header_field(
              rdata, 4
          ) != 32'(busy) || header_field(
              rdata, 5
          ) != 32'(experiment_open) || header_field(
              rdata, 6
          ) != 32'(backlog) || header_field(
              rdata, 7
          ) != 32'(windows_waiting)) begin
        fail($sformatf("header STATUS fields disagree with the block for %h", rdata));
      end
    end

    // Error bits, one event at a time
    union_mask = 0;
    for (int flag = 0; flag < 4; flag++) begin
      apb(1'b0, OFF_ID, 32'd0, 4'h0, '0, flag_pulse(flag), rdata, error);
      expect_read(OFF_ERR_FLAGS, ufd_header_mask(8 + flag), "header error bit");
      if (header_field(ufd_header_mask(8 + flag), 8 + flag) != 1) fail("header error shift");
      write(OFF_ERR_FLAGS, ufd_header_extra(0), 4'hF);
      union_mask |= ufd_header_mask(8 + flag);
    end
    if (union_mask != ufd_header_extra(0) || union_mask != FLAG_FIELDS) begin
      fail("header error masks");
    end
    if (ufd_header_extra(
            1
        ) != 32'h7F || ufd_header_extra(
            2
        ) != 32'hFFFF || ufd_header_extra(
            3
        ) != 32'hFFFF) begin
      fail("header mark masks");
    end
  endtask

  // Random mix, checked against the model every cycle. A reset ends idle, or before a setup
  // phase in the first cycle out of reset, in an access phase or in a setup phase.
  int unsigned resets_seen[4];

  task automatic random_reset();
    logic [31:0] rdata;
    logic        error;
    int unsigned waits;
    int unsigned cycles;
    int unsigned kind;
    cycles = $urandom_range(4, 1);
    kind = $urandom_range(3);
    resets_seen[kind]++;
    case (kind)
      0: do_reset(cycles);
      1: begin
        do_reset(cycles);
        transfer(1'($urandom_range(1)), 8'($urandom), $urandom, 4'($urandom), '0, '0, rdata, error,
                 waits);
        if (waits != 0) fail($sformatf("%0d wait states out of reset", waits));
      end
      2: begin
        next_cycle();
        setup_phase(1'($urandom_range(1)), 8'($urandom), $urandom, 4'($urandom));
        access_start();
        rst_n = 1'b0;
        repeat (cycles) next_cycle();
        rst_n = 1'b1;
        access_end(rdata, error, waits);
        if (waits != 1) fail($sformatf("%0d wait states after reset in an access phase", waits));
      end
      default: begin
        reset_then_transfer(cycles, 1'($urandom_range(1)), 8'($urandom), $urandom, pulse_of('0),
                            pulse_of('0), pulse_of('0), rdata, error, waits);
        if (waits != 1) fail($sformatf("%0d wait states from reset", waits));
      end
    endcase
  endtask

  task automatic test_random(input int unsigned transfers);
    logic [31:0] rdata;
    logic        error;
    logic [ 7:0] addr;
    background = 1'b1;
    for (int n = 0; n < transfers; n++) begin
      event_percent = ($urandom_range(9) == 0) ? 50 : 3;
      window_percent = ($urandom_range(9) == 0) ? 50 : 2;
      addr = ($urandom_range(9) == 0) ? 8'($urandom) :
          8'(4 * $urandom_range(MAPPED_WORDS - 1)) | 8'($urandom_range(3));
      apb($urandom_range(2) == 0, addr, $urandom, 4'($urandom), '0, '0, rdata, error);
      if ($urandom_range(3) == 0) apb_idle($urandom_range(5));
      if ($urandom_range(999) == 0) random_reset();
    end
    $display("resets of each kind: %0d %0d %0d %0d", resets_seen[0], resets_seen[1],
             resets_seen[2], resets_seen[3]);
    for (int kind = 0; kind < 4; kind++) begin
      if (resets_seen[kind] == 0) fail($sformatf("no reset of kind %0d", kind));
    end
  endtask

  string test_name;
  int unsigned transfers;

  initial begin
    cycle = 0;
    errors = 0;
    reads_checked = 0;
    completed = 1'b0;
    m_valid = 1'b0;
    resets_seen = '{default: 0};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("transfers=%d", transfers)) transfers = 20000;
    void'($urandom(seed));

    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    events = '0;
    window_latency = '0;
    busy = 1'b0;
    experiment_open = 1'b0;
    backlog = '0;
    windows_waiting = '0;
    background = 1'b0;
    event_percent = 5;
    window_percent = 5;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "reset_values": test_reset_values();
      "first_cycle": test_first_cycle();
      "rw_strobes": test_rw_strobes();
      "w1c": test_w1c();
      "rc_counters": test_rc_counters();
      "slverr": test_slverr();
      "irq": test_irq();
      "header": test_header();
      "read_timing": test_read_timing();
      "first_access": test_first_access();
      "back_to_back": test_back_to_back();
      "random": test_random(transfers);
      default: fail({"unknown test ", test_name});
    endcase
    apb_idle(4);

    $display("%0d reads checked against the register model, %0d errors", reads_checked, errors);
    if (errors == 0 && reads_checked > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
