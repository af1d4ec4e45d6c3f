// APB4 register block of the readout core. Register accesses follow the decoder's discipline:
// the response is captured from the setup phase into flops and presented in the access phase,
// so they take no wait state. CAL_DATA, SHOT_IQ and SHOT_STATE instead raise a request to the
// calibration table or the shot log from the setup phase on and hold PREADY low until done,
// addressed by CAL_ADDR or SHOT_ADDR as it was in the setup cycle.
module ufd_rdo_regs
  import ufd_rdo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    output logic irq,
    output cfg_t cfg,
    input  logic flushing,

    ufd_rdo_table_if.requester table_bus,
    ufd_rdo_shot_if.requester  shot,
    ufd_rdo_event_if.regs      events
);

  localparam int unsigned WORD_BYTES = APB_DATA_W / 8;
  localparam int unsigned CAL_ADDR_BITS = CAL_WORD_W + QUBIT_W + 1;
  localparam int unsigned CODEWORDS_W = 2 * STATES * CODEWORD_W;
  localparam int unsigned SHOT_ENABLE = QUBIT_W + 1;
  localparam int unsigned CTRL_W = 3;
  localparam logic [CTRL_W-1:0] CTRL_RESET = 3'b100;

  // CTRL fields
  localparam int unsigned CTRL_FEEDBACK_EN = 0;
  localparam int unsigned CTRL_LEAK_VALUE = 1;
  localparam int unsigned CTRL_DECODER_EN = 2;

  // Counter slots, in register order from READOUTS
  localparam int unsigned COUNT_READOUTS = 0;
  localparam int unsigned COUNT_RESULTS_0 = 1;
  localparam int unsigned COUNT_RESULTS_1 = 2;
  localparam int unsigned COUNT_RESULTS_LEAKED = 3;
  localparam int unsigned COUNT_CODEWORDS = 4;
  localparam int unsigned COUNT_FRAMING = 5;
  localparam int unsigned COUNT_SEQUENCE = 6;
  localparam int unsigned COUNT_PAIRING = 7;
  localparam int unsigned COUNT_STALL = 8;
  localparam int unsigned COUNT_LOGICAL = 9;
  localparam int unsigned COUNTERS = 10;

  localparam logic [APB_ADDR_W-1:0] COUNTER_OFFSET[COUNTERS] = '{
      REG_READOUTS,
      REG_RESULTS_0,
      REG_RESULTS_1,
      REG_RESULTS_LEAKED,
      REG_CODEWORDS_SENT,
      REG_FRAMING_ERRS,
      REG_SEQUENCE_ERRS,
      REG_PAIRING_ERRS,
      REG_STALL_CYCLES,
      REG_LOGICAL_RESULTS
  };

  // STATUS fields
  localparam int unsigned STATUS_OPEN = 0;
  localparam int unsigned STATUS_BASIS = 1;
  localparam int unsigned STATUS_MODE = 2;
  localparam int unsigned STATUS_RECEIVING = 3;
  localparam int unsigned STATUS_OWED_LO = 8;
  localparam int unsigned STATUS_BUFFERED_LO = 16;
  localparam int unsigned STATUS_BUFFERED_HI = 17;
  localparam int unsigned STATUS_FLUSHING = 20;

  typedef logic [2*STATES-1:0][CODEWORD_W-1:0] codeword_set_t;

  logic     [   APB_ADDR_W-1:0] offset;
  logic                         access;
  logic                         capture;
  logic                         mapped;
  logic                         write;
  logic     [   APB_DATA_W-1:0] byte_mask;

  logic     [       CTRL_W-1:0] ctrl;
  logic     [              1:0] next_exp;
  logic     [  CODEWORDS_W-1:0] codewords;
  logic     [       FLAG_W-1:0] irq_enable;
  logic     [CAL_ADDR_BITS-1:0] cal_addr;
  qubit_t                       shot_qubit;
  kind_e                        shot_kind;
  logic     [  SHOT_ADDR_W-1:0] shot_addr;
  logic     [       FLAG_W-1:0] flags;
  logic     [       FLAG_W-1:0] flag_events;
  logic     [       FLAG_W-1:0] flag_clear;
  logical_t                     logical;

  logic     [    COUNTER_W-1:0] counter            [COUNTERS];
  logic     [      COUNT_W-1:0] counter_event      [COUNTERS];
  logic     [     COUNTERS-1:0] counter_clear;

  logic                         setup;
  logic                         access_phase;
  logic     [CAL_ADDR_BITS-1:0] cal_addr_setup;
  logic                         cal_in_range_setup;
  logic     [  SHOT_ADDR_W-1:0] shot_addr_setup;
  logic     [CAL_ADDR_BITS-1:0] cal_target;
  logic     [  SHOT_ADDR_W-1:0] shot_target;
  logic                         cal_addr_in_range;

  logic     [   CAL_WORD_W-1:0] cal_word;
  qubit_t                       cal_qubit;
  kind_e                        cal_kind;
  logic                         cal_in_range;
  logic                         cal_data;
  logic                         cal_access;
  logic                         shot_access;
  logic                         memory;
  logic                         memory_done;
  logic     [   APB_DATA_W-1:0] memory_data;
  logic                         slave_error;
  logic                         respond;

  logic     [   APB_DATA_W-1:0] register_data;
  logic     [   APB_DATA_W-1:0] status;
  logic     [   APB_DATA_W-1:0] prdata_q;
  logic                         pready_q;
  logic                         pslverr_q;
  logic                         irq_q;
  logic                         unused_inputs;

  assign unused_inputs = ^{pprot, paddr[1:0]};

  // Access decode. The response is captured in every cycle of a transfer but its last.
  assign offset = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign access = psel && penable && pready_q;
  assign capture = psel && !access;
  assign write = access && pwrite && mapped;

  always_comb begin
    for (int unsigned lane = 0; lane < WORD_BYTES; lane++) begin
      byte_mask[lane*8+:8] = {8{pstrb[lane]}};
    end
  end

  // The map is contiguous up to SHOT_STATE and again over the counters
  assign mapped = (offset <= REG_SHOT_STATE)
      || ((offset >= REG_READOUTS) && (offset <= REG_LOGICAL_RESULTS));

  // Configuration and addresses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl       <= CTRL_RESET;
      next_exp   <= '0;
      codewords  <= '0;
      irq_enable <= '0;
      cal_addr   <= '0;
      shot_qubit <= '0;
      shot_kind  <= KIND_MEASURE;
      shot_addr  <= '0;
    end else if (write) begin
      case (offset)
        REG_CTRL:
        ctrl <= (ctrl & ~byte_mask[CTRL_W-1:0]) | (pwdata[CTRL_W-1:0] & byte_mask[CTRL_W-1:0]);
        REG_NEXT_EXP: next_exp <= (next_exp & ~byte_mask[1:0]) | (pwdata[1:0] & byte_mask[1:0]);
        REG_CODEWORDS:
        codewords <= (codewords & ~byte_mask[CODEWORDS_W-1:0])
            | (pwdata[CODEWORDS_W-1:0] & byte_mask[CODEWORDS_W-1:0]);
        REG_IRQ_ENABLE:
        irq_enable <= (irq_enable & ~byte_mask[FLAG_W-1:0])
            | (pwdata[FLAG_W-1:0] & byte_mask[FLAG_W-1:0] & FLAG_MASK);
        REG_CAL_ADDR:
        cal_addr <= (cal_addr & ~byte_mask[CAL_ADDR_BITS-1:0])
            | (pwdata[CAL_ADDR_BITS-1:0] & byte_mask[CAL_ADDR_BITS-1:0]);
        REG_SHOT_CTRL: begin
          shot_qubit <= shot.qubit;
          shot_kind  <= shot.kind;
        end
        REG_SHOT_ADDR: begin
          if (pstrb[0]) begin
            shot_addr <= pwdata[SHOT_ADDR_W-1:0];
          end
        end
        default: ;
      endcase
    end
  end

  assign cfg.decoder_enable = ctrl[CTRL_DECODER_EN];
  assign cfg.feedback_enable = ctrl[CTRL_FEEDBACK_EN];
  assign cfg.leak_value = ctrl[CTRL_LEAK_VALUE];
  assign cfg.next_basis = basis_e'(next_exp[0]);
  assign cfg.next_mode = reset_mode_e'(next_exp[1]);
  assign cfg.codewords = codeword_set_t'(codewords);

  // Shot log control. ENABLE sits in byte lane 1, so a write without that lane neither arms
  // nor stops the log and only changes the qubit and kind read back.
  assign shot.qubit = pstrb[0] ? pwdata[QUBIT_W-1:0] : shot_qubit;
  assign shot.kind = pstrb[0] ? kind_e'(pwdata[QUBIT_W]) : shot_kind;
  assign shot.arm = write && (offset == REG_SHOT_CTRL) && pstrb[1] && pwdata[SHOT_ENABLE];
  assign shot.disarm = write && (offset == REG_SHOT_CTRL) && pstrb[1] && !pwdata[SHOT_ENABLE];

  // Flags, set wins over a clear
  always_comb begin
    flag_events                = '0;
    flag_events[FLAG_FRAMING]  = events.framing;
    flag_events[FLAG_SEQUENCE] = events.sequence_error;
    flag_events[FLAG_PAIRING]  = events.pairing;
    flag_events[FLAG_DECODER]  = events.decoder_error;
    flag_events[FLAG_LOGICAL]  = events.logical_valid;
  end

  assign flag_clear = (write && offset == REG_FLAGS)
      ? (pwdata[FLAG_W-1:0] & byte_mask[FLAG_W-1:0]) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flags <= '0;
    end else begin
      flags <= ((flags & ~flag_clear) | flag_events) & FLAG_MASK;
    end
  end

  // Most recent logical result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      logical <= '0;
    end else if (events.logical_valid) begin
      logical <= events.logical;
    end
  end

  // Event counters
  assign counter_event[COUNT_READOUTS] = COUNT_W'(events.readout);
  assign counter_event[COUNT_RESULTS_0] = events.results[STATE_0];
  assign counter_event[COUNT_RESULTS_1] = events.results[STATE_1];
  assign counter_event[COUNT_RESULTS_LEAKED] = events.results[STATE_LEAKED];
  assign counter_event[COUNT_CODEWORDS] = events.codewords;
  assign counter_event[COUNT_FRAMING] = COUNT_W'(events.framing);
  assign counter_event[COUNT_SEQUENCE] = COUNT_W'(events.sequence_error);
  assign counter_event[COUNT_PAIRING] = COUNT_W'(events.pairing);
  assign counter_event[COUNT_STALL] = COUNT_W'(events.stall);
  assign counter_event[COUNT_LOGICAL] = COUNT_W'(events.logical_valid);

  always_comb begin
    for (int unsigned index = 0; index < COUNTERS; index++) begin
      counter_clear[index] = write && (offset == COUNTER_OFFSET[index]);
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

  // Memory address of the transfer
  // A core reset clears CAL_ADDR and SHOT_ADDR under a transfer that waits for its memory, and
  // the master holds that transfer until it asks again after the reset. We copy both registers
  // in each setup cycle and address the memory from the copy in the access phase. The copy has
  // no reset because it is read only while a transfer is open.
  assign setup = psel && !penable;
  assign access_phase = psel && penable;
  assign cal_addr_in_range = kind_e'(cal_addr[CAL_ADDR_BITS-1]) == KIND_DATA ?
      (cal_addr[CAL_WORD_W+:QUBIT_W] < QUBIT_W'(DATA_QUBITS)) :
      (cal_addr[CAL_WORD_W+:QUBIT_W] < QUBIT_W'(MEASURE_QUBITS));

  always_ff @(posedge clk) begin
    if (setup) begin
      cal_addr_setup     <= cal_addr;
      cal_in_range_setup <= cal_addr_in_range;
      shot_addr_setup    <= shot_addr;
    end
  end

  assign cal_target = access_phase ? cal_addr_setup : cal_addr;
  assign cal_in_range = access_phase ? cal_in_range_setup : cal_addr_in_range;
  assign shot_target = access_phase ? shot_addr_setup : shot_addr;

  // Calibration and shot log accesses
  assign cal_word = cal_target[CAL_WORD_W-1:0];
  assign cal_qubit = cal_target[CAL_WORD_W+:QUBIT_W];
  assign cal_kind = kind_e'(cal_target[CAL_ADDR_BITS-1]);

  assign cal_data = (offset == REG_CAL_DATA);
  assign cal_access = cal_data && cal_in_range;
  assign shot_access = !pwrite && ((offset == REG_SHOT_IQ) || (offset == REG_SHOT_STATE));
  assign memory = cal_access || shot_access;

  assign table_bus.request = rst_n && capture && cal_access;
  assign table_bus.write = pwrite;
  assign table_bus.kind = cal_kind;
  assign table_bus.qubit = cal_qubit;
  assign table_bus.word = cal_word;
  assign table_bus.wdata = pwdata;
  assign table_bus.wmask = byte_mask;

  assign shot.request = rst_n && capture && shot_access;
  assign shot.read_state = (offset == REG_SHOT_STATE);
  assign shot.addr = shot_target;

  assign memory_done = cal_access ? table_bus.done : shot.done;
  assign memory_data = cal_access ? table_bus.rdata : shot.rdata;

  // Register read data
  always_comb begin
    status                                        = '0;
    status[STATUS_OPEN]                           = events.experiment_open;
    status[STATUS_BASIS]                          = events.experiment_basis;
    status[STATUS_MODE]                           = events.experiment_mode;
    status[STATUS_RECEIVING]                      = events.receiving;
    status[STATUS_OWED_LO+:PAIR_LEVEL_W]          = events.pairs_owed;
    status[STATUS_BUFFERED_HI:STATUS_BUFFERED_LO] = events.rounds_buffered;
    status[STATUS_FLUSHING]                       = flushing;
  end

  always_comb begin
    register_data = '0;
    case (offset)
      REG_ID: register_data = ID_VALUE;
      REG_CTRL: register_data = APB_DATA_W'(ctrl);
      REG_NEXT_EXP: register_data = APB_DATA_W'(next_exp);
      REG_CODEWORDS: register_data = APB_DATA_W'(codewords);
      REG_STATUS: register_data = status;
      REG_FLAGS: register_data = APB_DATA_W'(flags);
      REG_IRQ_ENABLE: register_data = APB_DATA_W'(irq_enable);
      REG_LOGICAL: begin
        register_data[0] = logical.outcome;
        register_data[1] = logical.raw;
        register_data[2] = logical.basis;
        register_data[3] = logical.ok;
        register_data[APB_DATA_W-1-:EXPERIMENT_W] = logical.experiment;
      end
      REG_CAL_ADDR: register_data = APB_DATA_W'(cal_addr);
      REG_SHOT_CTRL: register_data = APB_DATA_W'({shot.enabled, shot_kind, shot_qubit});
      REG_SHOT_STATUS: register_data = APB_DATA_W'(shot.level);
      REG_SHOT_ADDR: register_data = APB_DATA_W'(shot_addr);
      default: begin
        for (int unsigned index = 0; index < COUNTERS; index++) begin
          if (offset == COUNTER_OFFSET[index]) begin
            register_data = counter[index];
          end
        end
      end
    endcase
  end

  // Response registers, zero outside the access phase
  assign slave_error = !mapped || (cal_data && !cal_in_range);
  assign respond = capture && (!memory || memory_done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prdata_q  <= '0;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= respond;
      pslverr_q <= respond && slave_error;
      if (!respond || pwrite || slave_error) begin
        prdata_q <= '0;
      end else if (memory) begin
        prdata_q <= memory_data;
      end else begin
        prdata_q <= register_data;
      end
    end
  end

  assign prdata  = prdata_q;
  assign pready  = pready_q;
  assign pslverr = pslverr_q;

  // Interrupt, one cycle behind the registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(flags & irq_enable);
    end
  end

  assign irq = irq_q;

endmodule
