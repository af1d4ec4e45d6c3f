// Model imports, the log and the records shared by the system testbench
package sys_tb_pkg;
  import ufd_rdo_pkg::*;

  // Decoder model and noise
  import "DPI-C" function void ufd_model_reset();
  import "DPI-C" function void ufd_model_beat(
    input int data,
    input int last,
    input int user
  );
  import "DPI-C" function int ufd_model_out_pop(
    output int data,
    output int user,
    output int last
  );
  import "DPI-C" function int ufd_model_out_count();
  import "DPI-C" function void ufd_noise_experiment(
    input int  seed,
    input int  rounds,
    input real p,
    input real q
  );
  import "DPI-C" function void ufd_noise_round(
    input  int         round,
    output bit [127:0] beats
  );
  import "DPI-C" function int ufd_noise_logical(input int basis);
  import "DPI-C" function void ufd_noise_errors(
    input  int           basis,
    output byte unsigned errors[DATA_QUBITS]
  );

  // Readout signal generator and model
  import "DPI-C" function void rdo_gen_init(
    input int  seed,
    input real spread,
    input real leak_probability
  );
  import "DPI-C" function void rdo_gen_cal_entry(
    input  int         kind,
    input  int         qubit,
    output bit [127:0] words
  );
  import "DPI-C" function int rdo_gen_state();
  import "DPI-C" function void rdo_gen_result(
    input  int kind,
    input  int qubit,
    input  int state,
    output int i,
    output int q
  );
  import "DPI-C" function void rdo_model_reset();
  import "DPI-C" function void rdo_model_write_cal_word(
    input int          kind,
    input int          qubit,
    input int          word,
    input int unsigned value
  );
  import "DPI-C" function void rdo_model_set_ctrl(input int unsigned value);
  import "DPI-C" function void rdo_model_set_next_exp(input int unsigned value);
  import "DPI-C" function void rdo_model_set_codewords(input int unsigned value);
  import "DPI-C" function int rdo_model_state(
    input int kind,
    input int qubit,
    input int i,
    input int q
  );
  import "DPI-C" function void rdo_model_readout_begin(
    input int kind,
    input int first
  );
  import "DPI-C" function void rdo_model_result(
    input int i,
    input int q
  );
  import "DPI-C" function void rdo_model_readout_end(input int damaged);
  import "DPI-C" function void rdo_model_stray();
  import "DPI-C" function int rdo_model_feedback_pop(
    output int kind,
    output int group,
    output int codewords,
    output int mask
  );
  import "DPI-C" function int rdo_model_round_pop(
    output bit [127:0] beats,
    output int         user
  );
  import "DPI-C" function int rdo_model_logical_pop(
    output int outcome,
    output int raw,
    output int basis,
    output int ok,
    output int experiment
  );
  import "DPI-C" function void rdo_model_decoder_beat(
    input int unsigned data,
    input int          user,
    input int          last
  );
  import "DPI-C" function int unsigned rdo_model_register(input int offset);
  import "DPI-C" function int rdo_model_pair_count();

  localparam int TRAILER_STATUS_BEAT = 8;

  // Counters compared with the model at the end of a test
  localparam int COMPARED_REGISTERS = 10;
  localparam logic [7:0] COMPARED_OFFSETS[COMPARED_REGISTERS] = '{
      REG_FLAGS,
      REG_READOUTS,
      REG_RESULTS_0,
      REG_RESULTS_1,
      REG_RESULTS_LEAKED,
      REG_CODEWORDS_SENT,
      REG_FRAMING_ERRS,
      REG_SEQUENCE_ERRS,
      REG_PAIRING_ERRS,
      REG_LOGICAL_RESULTS
  };

  // Run-wide settings and the failure path
  class sys_log;
    static string  test_name = "";
    static int     seed      = 1;
    static longint checks    = 0;
    static bit     failed    = 0;
    static bit     passed    = 0;

    static function void fail(string message);
      if (!failed) begin
        $display("TEST FAILED: %s: %s (seed %0d, time %0t)", test_name, message, seed, $time);
      end
      failed = 1;
      $finish;
    endfunction

    static function void note(string message);
      $display("[%0t] %s", $time, message);
    endfunction

    static function void check(bit condition, string message);
      checks++;
      if (!condition) fail(message);
    endfunction
  endclass

  function automatic int urange(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % 32'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic int qubits_of(int kind);
    return kind == int'(KIND_DATA) ? DATA_QUBITS : MEASURE_QUBITS;
  endfunction

  function automatic int beats_of(int kind);
    return kind == int'(KIND_DATA) ? DATA_BEATS : MEASURE_BEATS;
  endfunction

  // Round beats from the two stabilizer rows, beat 0 in bits 31:0
  function automatic bit [127:0] pack_round(bit [59:0] x_row, bit [59:0] z_row);
    return {4'd0, z_row[59:32], z_row[31:0], 4'd0, x_row[59:32], x_row[31:0]};
  endfunction

  function automatic bit [59:0] row_of(bit [127:0] beats, int basis);
    return basis == int'(BASIS_Z) ? {beats[123:96], beats[95:64]} : {beats[59:32], beats[31:0]};
  endfunction

  // One readout as the front end sends it
  class sys_readout;
    int         experiment;
    int         round;
    int         kind;
    bit         first;
    int         i_value        [DATA_QUBITS];
    int         q_value        [DATA_QUBITS];
    int         misreads;

    // Round expected from the noise and the discriminated outcomes, when it can be stated
    bit         independent;
    bit [127:0] expected_beats;

    // Cut by a front-end reset, and the results that reached the core
    bit         cut;
    int         results;

    function new(int experiment, int round, int kind, bit first);
      this.experiment = experiment;
      this.round = round;
      this.kind = kind;
      this.first = first;
      misreads = 0;
      independent = 0;
      expected_beats = '0;
      cut = 0;
      results = qubits_of(kind);
    endfunction

    function int beats();
      return beats_of(kind);
    endfunction

    function bit [63:0] beat_data(int beat);
      int qubit = 2 * beat;
      bit [63:0] data;
      data = {$urandom, $urandom};
      data[31:0] = {16'(q_value[qubit]), 16'(i_value[qubit])};
      if (qubit + 1 < qubits_of(kind)) begin
        data[63:32] = {16'(q_value[qubit+1]), 16'(i_value[qubit+1])};
      end
      return data;
    endfunction
  endclass

  // What a pairing entry stands for, kept beside the model's pairing FIFO
  class sys_pair_record;
    int experiment;
    int basis;
    bit closed_early;
    bit data_cut;
    bit clean;
    bit after_reset;
    bit sequence_opened;
    bit raw;
    bit logical_value;
    int data_misreads;
    longint fed_time_ps;

    function new(int experiment, int basis);
      this.experiment = experiment;
      this.basis = basis;
      closed_early = 0;
      data_cut = 0;
      clean = 0;
      after_reset = 0;
      sequence_opened = 0;
      raw = 0;
      logical_value = 0;
      data_misreads = 0;
      fed_time_ps = longint'($time);
    endfunction
  endclass

  // Expected logical result with its record and the decoder errors seen for its trailer
  typedef struct {
    int             outcome;
    int             raw;
    int             basis;
    int             ok;
    int             experiment;
    sys_pair_record record;
    bit             decoder_error;
  } expected_logical_t;

  typedef struct {
    int     outcome;
    int     raw;
    int     basis;
    int     ok;
    int     experiment;
    longint time_ps;
  } seen_logical_t;

  typedef struct {
    int kind;
    int group;
    int codewords;
    int mask;
  } feedback_beat_t;

  typedef struct {
    bit [127:0] beats;
    int         user;
    longint     time_ps;
  } seen_round_t;

  typedef struct {
    int unsigned data;
    int          user;
    int          last;
  } decoder_beat_t;

endpackage
