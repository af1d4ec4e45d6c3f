// Widths, formats and codes of the readout block
package ufd_rdo_pkg;

  // Qubits and readouts
  localparam int unsigned MEASURE_QUBITS = 120;
  localparam int unsigned DATA_QUBITS = 121;
  localparam int unsigned STABILIZERS = 60;
  localparam int unsigned LANES = 4;
  localparam int unsigned QUBIT_W = 7;
  localparam int unsigned GROUP_W = 5;
  localparam int unsigned LANE_W = 2;
  // Group counts serve the checkers and testbenches
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned MEASURE_GROUPS = 30;
  localparam int unsigned DATA_GROUPS = 31;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned MEASURE_BEATS = 60;
  localparam int unsigned DATA_BEATS = 61;
  localparam int unsigned BEAT_W = 6;

  // Results port: two results a beat, each a signed I and Q
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned RESULT_W = 2 * SAMPLE_W;
  localparam int unsigned RESULTS_PER_BEAT = 2;
  localparam int unsigned RX_DATA_W = RESULTS_PER_BEAT * RESULT_W;
  localparam int unsigned RX_USER_W = 3;
  localparam int unsigned RX_USER_START = 0;
  localparam int unsigned RX_USER_KIND = 1;
  localparam int unsigned RX_USER_FIRST = 2;

  // Decoder streams
  localparam int unsigned AXIS_W = 32;
  localparam int unsigned ROUND_BEATS = 4;
  localparam int unsigned ROUND_USER_W = 2;
  localparam int unsigned ROUND_W = 16;
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned TRAILER_BEATS = 9;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned RECORD_FLIP_X = 16;
  localparam int unsigned RECORD_FLIP_Z = 17;
  localparam int unsigned RECORD_ERROR = 18;
  localparam int unsigned TRAILER_ERROR_LO = 16;
  localparam int unsigned TRAILER_ERROR_HI = 19;

  // Calibration entry: two discriminants f = a I + b Q + c, exact in DISC_W bits
  localparam int unsigned COEF_W = 12;
  localparam int unsigned OFFSET_W = 28;
  localparam int unsigned PRODUCT_W = SAMPLE_W + COEF_W;
  localparam int unsigned DISC_W = 29;
  localparam int unsigned CAL_W = 128;
  localparam int unsigned CAL_WORDS = 4;
  localparam int unsigned CAL_WORD_W = 2;
  localparam int unsigned CAL_DEPTH = 64;
  localparam int unsigned CAL_ADDR_W = 6;

  // States and codewords
  localparam int unsigned STATE_W = 2;
  localparam int unsigned STATES = 3;
  localparam int unsigned CODEWORD_W = 4;
  localparam int unsigned COUNT_W = 3;

  // Buffers
  localparam int unsigned CDC_DEPTH = 8;
  localparam int unsigned ROUND_BUFFER_DEPTH = 2;
  localparam int unsigned PAIR_DEPTH = 16;
  localparam int unsigned PAIR_LEVEL_W = 5;
  localparam int unsigned SHOT_DEPTH = 256;
  localparam int unsigned SHOT_ADDR_W = 8;
  localparam int unsigned SHOT_LEVEL_W = 9;

  // Table access wait bound, in clk cycles of waiting for a free lookup slot
  localparam int unsigned TABLE_WAIT_LIMIT = 16;
  localparam int unsigned TABLE_WAIT_W = 5;

  // APB
  localparam int unsigned APB_ADDR_W = 8;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned EXPERIMENT_W = 16;

  typedef logic [QUBIT_W-1:0] qubit_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [ROUND_W-1:0] round_count_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic signed [DISC_W-1:0] disc_t;
  typedef logic [CODEWORD_W-1:0] codeword_t;
  typedef logic [STABILIZERS-1:0] stab_row_t;

  typedef enum logic {
    KIND_MEASURE = 1'b0,
    KIND_DATA    = 1'b1
  } kind_e;

  typedef enum logic {
    BASIS_X = 1'b0,
    BASIS_Z = 1'b1
  } basis_e;

  // Reset mode of an experiment's measure qubits
  typedef enum logic {
    MODE_RESET    = 1'b0,
    MODE_NO_RESET = 1'b1
  } reset_mode_e;

  typedef enum logic [STATE_W-1:0] {
    STATE_0      = 2'd0,
    STATE_1      = 2'd1,
    STATE_LEAKED = 2'd2
  } state_e;

  typedef struct packed {
    sample_t q;
    sample_t i;
  } result_t;

  // One crossing FIFO entry: up to four results of one group, in lane order
  typedef struct packed {
    result_t [LANES-1:0] results;
    group_t              group;
    logic [COUNT_W-1:0]  count;
    kind_e               kind;
    logic                first;
    logic                start;
    logic                finish;
    logic                damaged;
    logic                stray;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // Calibration entry as four 32-bit words, word 0 in bits 31:0
  typedef struct packed {
    logic [STATES-1:0] feedback_en;
    logic              leak_en;
    offset_t           c1;
    logic [3:0]        unused_b1;
    coef_t             b1;
    logic [3:0]        unused_a1;
    coef_t             a1;
    logic [3:0]        unused_c0;
    offset_t           c0;
    logic [3:0]        unused_b0;
    coef_t             b0;
    logic [3:0]        unused_a0;
    coef_t             a0;
  } cal_entry_t;

  // Word masks of the writable bits of each calibration word
  localparam logic [APB_DATA_W-1:0] CAL_WORD_MASK[CAL_WORDS] = '{
      32'h0FFF_0FFF,
      32'h0FFF_FFFF,
      32'h0FFF_0FFF,
      32'hFFFF_FFFF
  };

  // Configuration held by the register block
  typedef struct packed {
    logic                                decoder_enable;
    logic                                feedback_enable;
    logic                                leak_value;
    basis_e                              next_basis;
    reset_mode_e                         next_mode;
    logic [2*STATES-1:0][CODEWORD_W-1:0] codewords;
  } cfg_t;

  // Pairing entry of one experiment
  typedef struct packed {
    basis_e       basis;
    logic         has_parity;
    logic         parity;
    round_count_t rounds;
  } pair_entry_t;

  // Logical result of one experiment
  typedef struct packed {
    logic [EXPERIMENT_W-1:0] experiment;
    logic                    ok;
    basis_e                  basis;
    logic                    raw;
    logic                    outcome;
  } logical_t;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 8'h00;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 8'h04;
  localparam logic [APB_ADDR_W-1:0] REG_NEXT_EXP = 8'h08;
  localparam logic [APB_ADDR_W-1:0] REG_CODEWORDS = 8'h0C;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 8'h10;
  localparam logic [APB_ADDR_W-1:0] REG_FLAGS = 8'h14;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 8'h18;
  localparam logic [APB_ADDR_W-1:0] REG_LOGICAL = 8'h1C;
  localparam logic [APB_ADDR_W-1:0] REG_CAL_ADDR = 8'h20;
  localparam logic [APB_ADDR_W-1:0] REG_CAL_DATA = 8'h24;
  localparam logic [APB_ADDR_W-1:0] REG_SHOT_CTRL = 8'h28;
  localparam logic [APB_ADDR_W-1:0] REG_SHOT_STATUS = 8'h2C;
  localparam logic [APB_ADDR_W-1:0] REG_SHOT_ADDR = 8'h30;
  localparam logic [APB_ADDR_W-1:0] REG_SHOT_IQ = 8'h34;
  localparam logic [APB_ADDR_W-1:0] REG_SHOT_STATE = 8'h38;
  localparam logic [APB_ADDR_W-1:0] REG_READOUTS = 8'h40;
  localparam logic [APB_ADDR_W-1:0] REG_RESULTS_0 = 8'h44;
  localparam logic [APB_ADDR_W-1:0] REG_RESULTS_1 = 8'h48;
  localparam logic [APB_ADDR_W-1:0] REG_RESULTS_LEAKED = 8'h4C;
  localparam logic [APB_ADDR_W-1:0] REG_CODEWORDS_SENT = 8'h50;
  localparam logic [APB_ADDR_W-1:0] REG_FRAMING_ERRS = 8'h54;
  localparam logic [APB_ADDR_W-1:0] REG_SEQUENCE_ERRS = 8'h58;
  localparam logic [APB_ADDR_W-1:0] REG_PAIRING_ERRS = 8'h5C;
  localparam logic [APB_ADDR_W-1:0] REG_STALL_CYCLES = 8'h60;
  localparam logic [APB_ADDR_W-1:0] REG_LOGICAL_RESULTS = 8'h64;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h5546_5201;

  // FLAGS and IRQ_ENABLE bits
  localparam int unsigned FLAG_FRAMING = 0;
  localparam int unsigned FLAG_SEQUENCE = 1;
  localparam int unsigned FLAG_PAIRING = 2;
  localparam int unsigned FLAG_DECODER = 3;
  localparam int unsigned FLAG_LOGICAL = 8;
  localparam int unsigned FLAG_W = 9;
  localparam logic [FLAG_W-1:0] FLAG_MASK = 9'h10F;

  // Codeword of a kind and state, from the CODEWORDS register layout
  function automatic codeword_t codeword_of(logic [2*STATES-1:0][CODEWORD_W-1:0] codewords,
                                            kind_e kind, state_e state);
    return codewords[(kind==KIND_DATA?STATES : 0)+32'(state)];
  endfunction

  // Outcome of a state; a leaked qubit reads as the configured value
  function automatic logic outcome_of(state_e state, logic leak_value);
    case (state)
      STATE_0:      return 1'b0;
      STATE_1:      return 1'b1;
      STATE_LEAKED: return leak_value;
      default:      return 1'b0;
    endcase
  endfunction

endpackage
