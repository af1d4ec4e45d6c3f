// Shared definitions of the top-level testbench
package ufd_tb_pkg;
  import ufd_pkg::*;

  // Reference model
  import "DPI-C" function void ufd_model_set_cfg(
    input int weight_space,
    input int weight_time,
    input int weight_bound,
    input int predecoder_en
  );
  import "DPI-C" function void ufd_model_load_layer(
    input int layer,
    input bit [63:0] row
  );
  import "DPI-C" function int ufd_model_decode_basis(
    input int basis,
    input int layers,
    input int open_top
  );
  import "DPI-C" function int ufd_model_trace_next(
    output int kind,
    output int vertex,
    output int dir,
    output int arg
  );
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
    input int round,
    output bit [127:0] beats
  );
  import "DPI-C" function int ufd_noise_logical(input int basis);
  import "DPI-C" function int ufd_global_decode(input int basis);

  // Simulator hooks in ufd_tb_hooks.cpp
  import "DPI-C" function void ufd_tb_continue_on_error();
  import "DPI-C" function int ufd_tb_error_count();

  // Model trace kinds
  localparam int TRACE_SEED = 1;
  localparam int TRACE_MATCH = 2;
  localparam int TRACE_STEP = 3;
  localparam int TRACE_ATTACH = 4;
  localparam int TRACE_QUEUE = 5;
  localparam int TRACE_UNION = 6;
  localparam int TRACE_DROP = 7;
  localparam int TRACE_ABORT = 8;
  localparam int TRACE_DONE = 9;
  localparam int TRACE_CORRECTION = 10;

  // Register map
  localparam logic [7:0] REG_ID = 8'h00;
  localparam logic [7:0] REG_CTRL = 8'h04;
  localparam logic [7:0] REG_STATUS = 8'h08;
  localparam logic [7:0] REG_ERR_FLAGS = 8'h0C;
  localparam logic [7:0] REG_ERR_ENABLE = 8'h10;
  localparam logic [7:0] REG_BACKLOG_HWM = 8'h14;
  localparam logic [7:0] REG_LATENCY_HWM = 8'h18;
  localparam logic [7:0] REG_LATENCY_LAST = 8'h1C;
  localparam logic [7:0] REG_ROUNDS = 8'h20;
  localparam logic [7:0] REG_WINDOWS = 8'h24;
  localparam logic [7:0] REG_OVERFLOWS = 8'h28;
  localparam logic [7:0] REG_FRAMING_ERRS = 8'h2C;
  localparam logic [7:0] REG_SEQUENCE_ERRS = 8'h30;
  localparam logic [7:0] REG_CAPACITY_ERRS = 8'h34;

  localparam logic [31:0] ID_VALUE = 32'h5546_0B01;
  localparam logic [31:0] CTRL_RESET = 32'h0000_012A;

  localparam int FLAG_OVERFLOW = 0;
  localparam int FLAG_FRAMING = 1;
  localparam int FLAG_SEQUENCE = 2;
  localparam int FLAG_CAPACITY = 3;

  // Trailer status beat
  localparam int TRAILER_CAPACITY = 16;
  localparam int TRAILER_FRAMING = 17;
  localparam int TRAILER_SEQUENCE = 18;
  localparam int TRAILER_LOST_FINAL = 19;

  localparam int CYCLES_PER_ROUND = 64;

  typedef struct {
    logic [31:0] data;
    logic        last;
    logic [1:0]  user;
    bit          round_start;
    bit          closes_experiment;
    det_row_t    final_x;
    det_row_t    final_z;
  } beat_t;

  typedef struct {
    frame_t      frame_x;
    frame_t      frame_z;
    logic [31:0] status;
    int          records;
    bit          flip_x;
    bit          flip_z;
    bit          record_error;
    longint      cycle;
  } trailer_t;

  typedef struct {
    int vertex;
    int dir;
    int arg;
  } trace_event_t;

  typedef struct {
    int     experiment;
    int     window;
    int     first_round;
    int     rounds;
    bit     last;
    cfg_t   cfg;
    longint start_cycle;
    longint trigger_cycle;
    longint handoff_cycle;
    int     latency;
    int     defects[2];
    int     steps[2];
    int     unions[2];
    int     queued[2];
    int     matched[2];
    bit     aborted[2];
    int     extract_cycles;
    int     scan_cycles;
    int     drain_cycles;
    int     peel_cycles;
  } window_record_t;

  typedef struct {
    int       experiment;
    int       window;
    basis_e   basis;
    det_row_t carry;
  } carry_record_t;

  // State shared by the source, the sink and the test program
  cfg_t       model_cfg;
  trailer_t   trailers[$];
  det_row_t   final_syndrome_x[$];
  det_row_t   final_syndrome_z[$];
  bit         check_final_syndrome;
  longint     cycle_count;

  function automatic void fail(string message);
    $display("TEST FAILED: %s (cycle %0d)", message, cycle_count);
    $fatal(1, "%s", message);
  endfunction

  function automatic cfg_t default_cfg();
    return '{weight_space: 2'd2, weight_time: 2'd2, weight_bound: 2'd2, predecoder_en: 1'b1};
  endfunction

  function automatic logic [31:0] cfg_to_ctrl(cfg_t cfg);
    return {23'd0, cfg.predecoder_en, 2'd0, cfg.weight_bound, cfg.weight_time, cfg.weight_space};
  endfunction

  function automatic void apply_model_cfg(cfg_t cfg);
    model_cfg = cfg;
    ufd_model_set_cfg(int'(cfg.weight_space), int'(cfg.weight_time), int'(cfg.weight_bound),
                      int'(cfg.predecoder_en));
  endfunction

  function automatic string cfg_name(cfg_t cfg);
    return $sformatf("W_SPACE %0d W_TIME %0d W_BOUND %0d PRED_EN %0d", cfg.weight_space,
                     cfg.weight_time, cfg.weight_bound, cfg.predecoder_en);
  endfunction

  // Small generator so that every stream stays reproducible from its plusarg seed
  function automatic int unsigned next_random(inout int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned mix_seed(int unsigned seed, int unsigned salt);
    int unsigned state;
    state = seed * 32'h9E37_79B1 + salt * 32'h85EB_CA6B + 32'h2545_F491;
    if (state == 0) state = 32'h1234_5678;
    void'(next_random(state));
    void'(next_random(state));
    return state;
  endfunction

  function automatic bit chance(inout int unsigned state, int unsigned percent);
    return (next_random(state) % 100) < percent;
  endfunction

  // Lattice as in the Decoding specification, section Lattice and numbering. The searches stay
  // out of line, because Verilator unrolls their loops into every caller, and through the nested
  // calls one top-level test grew to 200,000 lines of C++.
  function automatic bit is_stabilizer(basis_e basis, int a, int b);
    bit x_type;
    x_type = ((a + b) % 2) == 0;
    if ((basis == BASIS_X) != x_type) return 1'b0;
    if (a >= 1 && a <= 10 && b >= 1 && b <= 10) return 1'b1;
    if (basis == BASIS_X) return (a == 0 || a == 11) && b >= 1 && b <= 10;
    return (b == 0 || b == 11) && a >= 1 && a <= 10;
  endfunction

  function automatic void detector_corner(basis_e basis, int det, output int a, output int b);
    /*verilator no_inline_task*/
    int count;
    count = 0;
    a = -1;
    b = -1;
    for (int row = 0; row <= 11; row++) begin
      for (int column = 0; column <= 11; column++) begin
        if (is_stabilizer(basis, row, column)) begin
          if (count == det) begin
            a = row;
            b = column;
            return;
          end
          count++;
        end
      end
    end
  endfunction

  function automatic int detector_at(basis_e basis, int a, int b);
    /*verilator no_inline_task*/
    int count;
    count = 0;
    for (int row = 0; row <= 11; row++) begin
      for (int column = 0; column <= 11; column++) begin
        if (is_stabilizer(basis, row, column)) begin
          if (row == a && column == b) return count;
          count++;
        end
      end
    end
    return -1;
  endfunction

  // Qubit crossed by a spatial edge, -1 when the direction has no qubit
  function automatic int edge_qubit(basis_e basis, int det, int dir);
    /*verilator no_inline_task*/
    int a;
    int b;
    int i;
    int j;
    detector_corner(basis, det, a, b);
    i = (dir == 1 || dir == 2) ? a - 1 : a;
    j = (dir == 1 || dir == 3) ? b - 1 : b;
    if (dir < 1 || dir > 4 || i < 0 || i > 10 || j < 0 || j > 10) return -1;
    return 11 * i + j;
  endfunction

  function automatic bit on_support(basis_e basis, int qubit);
    return (basis == BASIS_X) ? (qubit % 11 == 0) : (qubit < 11);
  endfunction

  function automatic det_row_t syndrome_of(basis_e basis, frame_t errors);
    /*verilator no_inline_task*/
    det_row_t syndrome;
    int det;
    syndrome = '0;
    det = 0;
    for (int a = 0; a <= 11; a++) begin
      for (int b = 0; b <= 11; b++) begin
        if (is_stabilizer(basis, a, b)) begin
          for (int i = a - 1; i <= a; i++) begin
            for (int j = b - 1; j <= b; j++) begin
              if (i >= 0 && i <= 10 && j >= 0 && j <= 10) syndrome[det] ^= errors[11*i+j];
            end
          end
          det++;
        end
      end
    end
    return syndrome;
  endfunction

  // The support is column 0 for X and row 0 for Z
  function automatic bit logical_parity(basis_e basis, frame_t frame);
    bit parity;
    parity = 1'b0;
    for (int k = 0; k < 11; k++) begin
      parity ^= (basis == BASIS_X) ? frame[11*k] : frame[k];
    end
    return parity;
  endfunction

  function automatic string vertex_name(int vertex);
    if (vertex == int'(BOUNDARY_VERTEX)) return "B";
    return $sformatf("(%0d,%0d)", vertex / 64, vertex % 64);
  endfunction

  function automatic string dir_name(int dir);
    case (dir)
      1: return "NW";
      2: return "NE";
      3: return "SW";
      4: return "SE";
      5: return "DOWN";
      6: return "UP";
      default: return "NONE";
    endcase
  endfunction

  function automatic string basis_name(basis_e basis);
    return (basis == BASIS_X) ? "X" : "Z";
  endfunction

  function automatic frame_t trailer_frame(logic [31:0] beat0, logic [31:0] beat1,
                                           logic [31:0] beat2, logic [31:0] beat3);
    return {beat3[24:0], beat2, beat1, beat0};
  endfunction

endpackage
