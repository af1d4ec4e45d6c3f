// Shared definitions of the readout testbench: model imports, records and the log
package rdo_tb_pkg;
  import ufd_rdo_pkg::*;

  // Signal generator and reference model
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
  import "DPI-C" function int unsigned rdo_model_read_cal_word(
    input int kind,
    input int qubit,
    input int word
  );
  import "DPI-C" function void rdo_model_set_ctrl(input int unsigned value);
  import "DPI-C" function void rdo_model_set_next_exp(input int unsigned value);
  import "DPI-C" function void rdo_model_set_codewords(input int unsigned value);
  import "DPI-C" function void rdo_model_clear_flags(input int unsigned mask);
  import "DPI-C" function void rdo_model_clear_counter(input int offset);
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

  import "DPI-C" function void rdo_tb_continue_on_error();
  import "DPI-C" function int rdo_tb_error_count();

  // Counters that the model tracks, in register order
  localparam int TRACKED_COUNTERS = 9;
  localparam logic [7:0] TRACKED_OFFSETS[TRACKED_COUNTERS] = '{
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

  // Cycles of the slower clock within which a flush completes after the later reset
  localparam int FLUSH_BOUND_CYCLES = 28;

  // CTRL fields; DECODER_EN resets to 1
  localparam int CTRL_FEEDBACK_EN = 0;
  localparam int CTRL_LEAK_VALUE = 1;
  localparam int CTRL_DECODER_EN = 2;
  localparam bit [31:0] CTRL_RESET = 32'h4;
  localparam bit [31:0] CTRL_MASK = 32'h7;

  // STATUS fields
  localparam int STATUS_OPEN = 0;
  localparam int STATUS_BASIS = 1;
  localparam int STATUS_MODE = 2;
  localparam int STATUS_FLUSH = 20;

  // Run-wide settings and the failure path
  class rdo_log;
    static string  test_name = "";
    static int     seed      = 1;
    static longint checks    = 0;
    static bit     failed    = 0;

    // $finish ends the run once the calling process yields, so later failures may still print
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

  function automatic int beats_of(int kind);
    return kind == int'(KIND_DATA) ? DATA_BEATS : MEASURE_BEATS;
  endfunction

  function automatic int qubits_of(int kind);
    return kind == int'(KIND_DATA) ? DATA_QUBITS : MEASURE_QUBITS;
  endfunction

  function automatic int groups_of(int kind);
    return kind == int'(KIND_DATA) ? DATA_GROUPS : MEASURE_GROUPS;
  endfunction

  // One readout as the receiver takes it, from its start beat to its end
  class rdo_readout;
    int     id;
    int     kind;
    bit     first;
    int     beats;
    int     i_value       [          $];
    int     q_value       [          $];
    bit     ended;
    bit     damaged;
    longint first_time;
    longint last_time;
    longint group_time    [DATA_GROUPS];

    // A reset or flush left its arrival open; the feedback beats settle it
    bit     uncertain;
    bit     dropped;
    bit     cut_in_flight;

    // Position of its round since the last core reset, -1 while a flush leaves it open
    int     round_index;

    function new(int id, int kind, bit first, longint now);
      this.id = id;
      this.kind = kind;
      this.first = first;
      first_time = now;
      last_time = now;
      foreach (group_time[g]) group_time[g] = 0;
    endfunction

    function int results();
      return i_value.size();
    endfunction

    function int groups();
      return (results() + LANES - 1) / LANES;
    endfunction
  endclass

  typedef enum int {
    EV_READOUT,
    EV_STRAY,
    EV_CAL,
    EV_CTRL,
    EV_NEXT_EXP,
    EV_CODEWORDS,
    EV_CLEAR_FLAGS,
    EV_CLEAR_COUNTER,
    EV_DECODER,
    EV_FLUSH
  } event_kind_e;

  // One input of the model, kept in arrival order until it can be fed
  class rdo_event;
    event_kind_e kind;
    longint      time_ps;
    rdo_readout  readout;
    int          kind_field;
    int          qubit;
    int          word;
    int unsigned value;
    int          user;
    int          last;
    bit          applied;
    bit          taken_early;

    function new(event_kind_e kind, longint time_ps);
      this.kind = kind;
      this.time_ps = time_ps;
    endfunction
  endclass

  // Output beats as the block presented them
  typedef struct {
    int     kind;
    int     group;
    int     codewords;
    int     mask;
    longint time_ps;
  } feedback_beat_t;

  typedef struct {
    bit [127:0] beats;
    int         user;
    longint     time_ps;
    longint     tready_low_time;
  } round_t;

  typedef struct {
    int     outcome;
    int     raw;
    int     basis;
    int     ok;
    int     experiment;
    longint time_ps;
  } logical_result_t;

endpackage
