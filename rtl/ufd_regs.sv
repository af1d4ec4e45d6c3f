// APB4 register block with side-effect-free reads. Read data, PREADY and PSLVERR all come from
// flops: the setup phase captures the addressed register and the access phase drives it, so a
// transfer needs no wait state. Only a setup phase that falls in reset costs one, because its
// capture was lost.
module ufd_regs
  import ufd_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 psel,
    input  logic                 penable,
    input  logic                 pwrite,
    input  logic [          7:0] paddr,
    input  logic [         31:0] pwdata,
    input  logic [          3:0] pstrb,
    input  logic [          2:0] pprot,
    output logic [         31:0] prdata,
    output logic                 pready,
    output logic                 pslverr,
    output logic                 irq,
    output cfg_t                 cfg,
    input  logic                 busy,
    input  logic                 experiment_open,
    input  logic [BACKLOG_W-1:0] backlog,
    input  logic [          3:0] windows_waiting,
    input  logic                 round_event,
    input  logic                 window_event,
    input  logic [         15:0] window_latency,
    input  logic                 overflow_event,
    input  logic                 framing_event,
    input  logic                 sequence_event,
    input  logic                 capacity_event
);

  localparam int unsigned WORD_ADDR_W = 6;
  localparam int unsigned FLAG_COUNT = 4;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned LATENCY_W = 16;

  localparam logic [31:0] ID_VALUE = 32'h5546_0B01;

  // Word addresses (byte offset / 4)
  localparam logic [WORD_ADDR_W-1:0] ADDR_ID = 6'h00;
  localparam logic [WORD_ADDR_W-1:0] ADDR_CTRL = 6'h01;
  localparam logic [WORD_ADDR_W-1:0] ADDR_STATUS = 6'h02;
  localparam logic [WORD_ADDR_W-1:0] ADDR_ERR_FLAGS = 6'h03;
  localparam logic [WORD_ADDR_W-1:0] ADDR_ERR_ENABLE = 6'h04;
  localparam logic [WORD_ADDR_W-1:0] ADDR_BACKLOG_HWM = 6'h05;
  localparam logic [WORD_ADDR_W-1:0] ADDR_LATENCY_HWM = 6'h06;
  localparam logic [WORD_ADDR_W-1:0] ADDR_LATENCY_LAST = 6'h07;
  localparam logic [WORD_ADDR_W-1:0] ADDR_ROUNDS = 6'h08;
  localparam logic [WORD_ADDR_W-1:0] ADDR_WINDOWS = 6'h09;
  localparam logic [WORD_ADDR_W-1:0] ADDR_OVERFLOWS = 6'h0A;
  localparam logic [WORD_ADDR_W-1:0] ADDR_FRAMING_ERRS = 6'h0B;
  localparam logic [WORD_ADDR_W-1:0] ADDR_SEQUENCE_ERRS = 6'h0C;
  localparam logic [WORD_ADDR_W-1:0] ADDR_CAPACITY_ERRS = 6'h0D;

  // CTRL reset values
  localparam logic [1:0] WEIGHT_RESET = 2'd2;
  localparam logic PREDECODER_RESET = 1'b1;

  // Counter slots, in register order from ROUNDS
  localparam int unsigned COUNT_ROUNDS = 0;
  localparam int unsigned COUNT_WINDOWS = 1;
  localparam int unsigned COUNT_OVERFLOWS = 2;
  localparam int unsigned COUNT_FRAMING = 3;
  localparam int unsigned COUNT_SEQUENCE = 4;
  localparam int unsigned COUNT_CAPACITY = 5;
  localparam int unsigned COUNTERS = 6;

  logic [WORD_ADDR_W-1:0] word_addr;
  logic                   access;
  logic                   mapped;
  logic                   write;
  logic [ FLAG_COUNT-1:0] flag_events;
  logic [ FLAG_COUNT-1:0] flag_clear;
  logic [ FLAG_COUNT-1:0] err_flags;
  logic [ FLAG_COUNT-1:0] err_enable;
  logic [  BACKLOG_W-1:0] backlog_hwm;
  logic [  LATENCY_W-1:0] latency_hwm;
  logic                   latency_seen;
  logic [  LATENCY_W-1:0] latency_last;
  logic                   backlog_clear;
  logic                   latency_clear;
  logic [  COUNTER_W-1:0] counter       [COUNTERS];
  logic [   COUNTERS-1:0] counter_event;
  logic [   COUNTERS-1:0] counter_clear;
  logic [WORD_ADDR_W-1:0] counter_word  [COUNTERS];
  logic                   setup_capture;
  logic                   capture_read;
  logic [           31:0] read_data;
  logic [           31:0] prdata_q;
  logic                   pready_q;
  logic                   pslverr_q;
  logic                   irq_q;
  logic                   unused_inputs;

  // A ripple comparison from the low bit up maps smaller than a subtractor's prefix network
  function automatic logic exceeds(logic [LATENCY_W-1:0] value, logic [LATENCY_W-1:0] mark);
    logic above;
    above = 1'b0;
    for (int unsigned bit_index = 0; bit_index < LATENCY_W; bit_index++) begin
      if (value[bit_index] != mark[bit_index]) begin
        above = value[bit_index];
      end
    end
    return above;
  endfunction

  assign unused_inputs = ^{pprot, paddr[1:0], pwdata[31:9], pwdata[7:6], pstrb[3:2]};

  // Access decode. Every cycle of a transfer but its last captures the response, so PREADY is
  // high in the access phase that follows a setup phase out of reset.
  assign word_addr = paddr[7:2];
  assign access = psel && penable && pready_q;
  assign setup_capture = psel && !access;
  assign mapped = (word_addr <= ADDR_CAPACITY_ERRS);
  assign write = access && pwrite && mapped;

  // Configuration
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.weight_space  <= WEIGHT_RESET;
      cfg.weight_time   <= WEIGHT_RESET;
      cfg.weight_bound  <= WEIGHT_RESET;
      cfg.predecoder_en <= PREDECODER_RESET;
      err_enable        <= '0;
    end else if (write) begin
      if (word_addr == ADDR_CTRL && pstrb[0]) begin
        cfg.weight_space <= pwdata[1:0];
        cfg.weight_time  <= pwdata[3:2];
        cfg.weight_bound <= pwdata[5:4];
      end
      if (word_addr == ADDR_CTRL && pstrb[1]) begin
        cfg.predecoder_en <= pwdata[8];
      end
      if (word_addr == ADDR_ERR_ENABLE && pstrb[0]) begin
        err_enable <= pwdata[FLAG_COUNT-1:0];
      end
    end
  end

  // Error flags, set wins over a clear
  assign flag_events = {capacity_event, sequence_event, framing_event, overflow_event};
  assign flag_clear = (write && word_addr == ADDR_ERR_FLAGS && pstrb[0]) ?
      pwdata[FLAG_COUNT-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_flags <= '0;
    end else begin
      err_flags <= (err_flags & ~flag_clear) | flag_events;
    end
  end

  // High-water marks
  assign backlog_clear = write && (word_addr == ADDR_BACKLOG_HWM);
  assign latency_clear = write && (word_addr == ADDR_LATENCY_HWM);

  // The scheduler holds the latency of the last window handed off from its window_event on, so
  // LATENCY_LAST reads that register and only a flag for the first window after reset is kept
  assign latency_last  = (latency_seen || window_event) ? window_latency : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backlog_hwm  <= '0;
      latency_hwm  <= '0;
      latency_seen <= 1'b0;
    end else begin
      if (backlog_clear || exceeds(LATENCY_W'(backlog), LATENCY_W'(backlog_hwm))) begin
        backlog_hwm <= backlog;
      end

      if (latency_clear || (window_event && exceeds(window_latency, latency_hwm))) begin
        latency_hwm <= latency_last;
      end

      if (window_event) begin
        latency_seen <= 1'b1;
      end
    end
  end

  // Event counters
  assign counter_event[COUNT_ROUNDS] = round_event;
  assign counter_event[COUNT_WINDOWS] = window_event;
  assign counter_event[COUNT_OVERFLOWS] = overflow_event;
  assign counter_event[COUNT_FRAMING] = framing_event;
  assign counter_event[COUNT_SEQUENCE] = sequence_event;
  assign counter_event[COUNT_CAPACITY] = capacity_event;

  assign counter_word[COUNT_ROUNDS] = ADDR_ROUNDS;
  assign counter_word[COUNT_WINDOWS] = ADDR_WINDOWS;
  assign counter_word[COUNT_OVERFLOWS] = ADDR_OVERFLOWS;
  assign counter_word[COUNT_FRAMING] = ADDR_FRAMING_ERRS;
  assign counter_word[COUNT_SEQUENCE] = ADDR_SEQUENCE_ERRS;
  assign counter_word[COUNT_CAPACITY] = ADDR_CAPACITY_ERRS;

  always_comb begin
    for (int unsigned index = 0; index < COUNTERS; index++) begin
      counter_clear[index] = write && (word_addr == counter_word[index]);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < COUNTERS; index++) begin
      if (!rst_n) begin
        counter[index] <= '0;
      end else if (counter_clear[index]) begin
        counter[index] <= COUNTER_W'(counter_event[index]);
      end else begin
        counter[index] <= counter[index] + COUNTER_W'(counter_event[index]);
      end
    end
  end

  // Read data
  // Each selected field is ORed into zero, which maps smaller than a case multiplexer
  assign capture_read = setup_capture && !pwrite;

  always_comb begin
    read_data = '0;
    if (capture_read && word_addr == ADDR_ID) begin
      read_data = read_data | ID_VALUE;
    end
    if (capture_read && word_addr == ADDR_CTRL) begin
      read_data[1:0] = read_data[1:0] | cfg.weight_space;
      read_data[3:2] = read_data[3:2] | cfg.weight_time;
      read_data[5:4] = read_data[5:4] | cfg.weight_bound;
      read_data[8]   = read_data[8] | cfg.predecoder_en;
    end
    if (capture_read && word_addr == ADDR_STATUS) begin
      read_data[0]     = read_data[0] | busy;
      read_data[1]     = read_data[1] | experiment_open;
      read_data[14:8]  = read_data[14:8] | backlog;
      read_data[19:16] = read_data[19:16] | windows_waiting;
    end
    if (capture_read && word_addr == ADDR_ERR_FLAGS) begin
      read_data[FLAG_COUNT-1:0] = read_data[FLAG_COUNT-1:0] | err_flags;
    end
    if (capture_read && word_addr == ADDR_ERR_ENABLE) begin
      read_data[FLAG_COUNT-1:0] = read_data[FLAG_COUNT-1:0] | err_enable;
    end
    if (capture_read && word_addr == ADDR_BACKLOG_HWM) begin
      read_data[BACKLOG_W-1:0] = read_data[BACKLOG_W-1:0] | backlog_hwm;
    end
    if (capture_read && word_addr == ADDR_LATENCY_HWM) begin
      read_data[LATENCY_W-1:0] = read_data[LATENCY_W-1:0] | latency_hwm;
    end
    if (capture_read && word_addr == ADDR_LATENCY_LAST) begin
      read_data[LATENCY_W-1:0] = read_data[LATENCY_W-1:0] | latency_last;
    end
    for (int unsigned index = 0; index < COUNTERS; index++) begin
      if (capture_read && word_addr == counter_word[index]) begin
        read_data = read_data | counter[index];
      end
    end
  end

  // Response registers, zero outside the access phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prdata_q  <= '0;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      prdata_q  <= read_data;
      pready_q  <= setup_capture;
      pslverr_q <= setup_capture && !mapped;
    end
  end

  // The response flops clear one edge into reset, so reset also gates them, as it does irq
  assign prdata  = rst_n ? prdata_q : '0;
  assign pready  = pready_q && rst_n;
  assign pslverr = pslverr_q && rst_n;

  // Interrupt, one cycle behind the registers and gated low through reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(err_flags & err_enable);
    end
  end

  assign irq = irq_q && rst_n;

endmodule
