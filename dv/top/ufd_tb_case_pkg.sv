// Directed case files, written as the physical errors of each experiment
//
// A case file is plain text, one statement per line, and '#' starts a comment. Statements apply
// to the experiment opened by the latest 'experiment' line, except 'cfg', which applies to every
// experiment after it. Bases are X or Z, and an error is named by the basis whose stabilizers
// see it (a Z error is a "data X" line). The testbench turns the errors into stabilizer outcomes.
//
//   cfg <w_space> <w_time> <w_bound> <pred_en>   CTRL fields, written while the block is idle
//   experiment <rounds>                          new experiment, whose last round is the final one
//   data <basis> <qubit> <round>                 data qubit flipped before <round>, for good
//   measure <basis> <detector> <round>           outcome of <detector> misread in <round> only
//   expect logical <basis> <0|1>                 XOR of the records' flip bits
//   expect corrected <basis>                     no logical error, so the frame and the injected
//                                                errors have equal parity on the support
//   expect frame <basis> zero|injected           the trailer frame is empty or equals the errors
//   expect windows <count>                       windows handed off for the experiment
//   expect carry <basis> <window> none|<det>...  carry applied to layer 0 of that window
//
// Qubits are numbered 11 i + j, detectors as in the Decoding specification, rounds from 0. A
// measurement error on the final round is refused, because the final round is perfect.
package ufd_tb_case_pkg;
  import ufd_pkg::*;
  import ufd_tb_pkg::*;

  typedef enum int {
    EXPECT_LOGICAL,
    EXPECT_CORRECTED,
    EXPECT_FRAME_ZERO,
    EXPECT_FRAME_INJECTED,
    EXPECT_WINDOWS,
    EXPECT_CARRY
  } expect_kind_e;

  typedef struct {
    expect_kind_e kind;
    basis_e       basis;
    int           value;
    int           window;
    det_row_t     carry;
    int           line;
  } case_expect_t;

  class ufd_tb_case_experiment;
    int           rounds;
    cfg_t         cfg;
    int           line;
    basis_e       data_basis[$];
    int           data_qubit[$];
    int           data_round[$];
    basis_e       measure_basis[$];
    int           measure_detector[$];
    int           measure_round[$];
    case_expect_t expects[$];

    // Stabilizer outcomes of one round, and the errors injected up to it
    function automatic void outcomes(int round, output det_row_t row_x, output det_row_t row_z,
                                     output frame_t errors_x, output frame_t errors_z);
      errors_x = '0;
      errors_z = '0;
      foreach (data_qubit[k]) begin
        if (data_round[k] <= round) begin
          if (data_basis[k] == BASIS_X) errors_x[data_qubit[k]] ^= 1'b1;
          else errors_z[data_qubit[k]] ^= 1'b1;
        end
      end
      row_x = syndrome_of(BASIS_X, errors_x);
      row_z = syndrome_of(BASIS_Z, errors_z);
      foreach (measure_detector[k]) begin
        if (measure_round[k] == round) begin
          if (measure_basis[k] == BASIS_X) row_x[measure_detector[k]] ^= 1'b1;
          else row_z[measure_detector[k]] ^= 1'b1;
        end
      end
    endfunction
  endclass

  class ufd_tb_case_file;
    string                  path;
    ufd_tb_case_experiment  experiments[$];

    local int               line_number;

    local function automatic void refuse(string message);
      fail($sformatf("%s line %0d: %s", path, line_number, message));
    endfunction

    local function automatic void split(string text, ref string tokens[$]);
      string token;
      token = "";
      tokens.delete();
      for (int k = 0; k < text.len(); k++) begin
        byte character;
        character = text.getc(k);
        if (character == "#") break;
        if (character == " " || character == "\t" || character == "\n" || character == 8'd13) begin
          if (token.len() > 0) tokens.push_back(token);
          token = "";
        end else begin
          token = {token, string'(character)};
        end
      end
      if (token.len() > 0) tokens.push_back(token);
    endfunction

    local function automatic int number(string token, int low, int high);
      int value;
      if (token.len() == 0) refuse("missing number");
      for (int k = 0; k < token.len(); k++) begin
        if (token.getc(k) < "0" || token.getc(k) > "9") refuse($sformatf("'%s' is no number", token));
      end
      value = token.atoi();
      if (value < low || value > high) begin
        refuse($sformatf("%0d is outside %0d to %0d", value, low, high));
      end
      return value;
    endfunction

    local function automatic basis_e basis(string token);
      if (token == "X") return BASIS_X;
      if (token == "Z") return BASIS_Z;
      refuse($sformatf("'%s' is no basis", token));
      return BASIS_X;
    endfunction

    local function automatic void need(ref string tokens[$], input int count);
      if (tokens.size() != count) begin
        refuse($sformatf("'%s' takes %0d words, found %0d", tokens[0], count, tokens.size()));
      end
    endfunction

    local function automatic ufd_tb_case_experiment open_experiment(ref string tokens[$]);
      if (experiments.size() == 0) refuse($sformatf("'%s' before any experiment", tokens[0]));
      return experiments[$];
    endfunction

    function automatic void load(string file_path);
      int handle;
      string text;
      string tokens[$];
      cfg_t cfg;
      path = file_path;
      cfg = default_cfg();
      handle = $fopen(path, "r");
      if (handle == 0) fail($sformatf("cannot open case file %s", path));
      line_number = 0;
      while ($fgets(text, handle) != 0) begin
        ufd_tb_case_experiment experiment;
        line_number++;
        split(text, tokens);
        if (tokens.size() == 0) continue;
        case (tokens[0])
          "cfg": begin
            need(tokens, 5);
            cfg.weight_space = 2'(number(tokens[1], 0, 3));
            cfg.weight_time = 2'(number(tokens[2], 0, 3));
            cfg.weight_bound = 2'(number(tokens[3], 0, 3));
            cfg.predecoder_en = 1'(number(tokens[4], 0, 1));
          end
          "experiment": begin
            need(tokens, 2);
            experiment = new();
            experiment.rounds = number(tokens[1], 1, 65535);
            experiment.cfg = cfg;
            experiment.line = line_number;
            experiments.push_back(experiment);
          end
          "data": begin
            need(tokens, 4);
            experiment = open_experiment(tokens);
            experiment.data_basis.push_back(basis(tokens[1]));
            experiment.data_qubit.push_back(number(tokens[2], 0, QUBITS - 1));
            experiment.data_round.push_back(number(tokens[3], 0, experiment.rounds - 1));
          end
          "measure": begin
            need(tokens, 4);
            experiment = open_experiment(tokens);
            experiment.measure_basis.push_back(basis(tokens[1]));
            experiment.measure_detector.push_back(number(tokens[2], 0, DETECTORS - 1));
            experiment.measure_round.push_back(number(tokens[3], 0, experiment.rounds - 2));
          end
          "expect": begin
            case_expect_t item;
            experiment = open_experiment(tokens);
            if (tokens.size() < 2) refuse("'expect' needs a kind");
            item = '{kind: EXPECT_LOGICAL, basis: BASIS_X, value: 0, window: 0, carry: '0,
                     line: line_number};
            case (tokens[1])
              "logical": begin
                need(tokens, 4);
                item.kind = EXPECT_LOGICAL;
                item.basis = basis(tokens[2]);
                item.value = number(tokens[3], 0, 1);
              end
              "corrected": begin
                need(tokens, 3);
                item.kind = EXPECT_CORRECTED;
                item.basis = basis(tokens[2]);
              end
              "frame": begin
                need(tokens, 4);
                item.basis = basis(tokens[2]);
                if (tokens[3] == "zero") item.kind = EXPECT_FRAME_ZERO;
                else if (tokens[3] == "injected") item.kind = EXPECT_FRAME_INJECTED;
                else refuse($sformatf("frame expectation '%s'", tokens[3]));
              end
              "windows": begin
                need(tokens, 3);
                item.kind = EXPECT_WINDOWS;
                item.value = number(tokens[2], 1, 65535);
              end
              "carry": begin
                if (tokens.size() < 5) refuse("'expect carry' needs a basis, a window and detectors");
                item.kind = EXPECT_CARRY;
                item.basis = basis(tokens[2]);
                item.window = number(tokens[3], 1, 65535);
                if (tokens[4] != "none") begin
                  for (int k = 4; k < tokens.size(); k++) begin
                    item.carry[number(tokens[k], 0, DETECTORS - 1)] = 1'b1;
                  end
                end else begin
                  need(tokens, 5);
                end
              end
              default: refuse($sformatf("unknown expectation '%s'", tokens[1]));
            endcase
            experiment.expects.push_back(item);
          end
          default: refuse($sformatf("unknown statement '%s'", tokens[0]));
        endcase
      end
      $fclose(handle);
      if (experiments.size() == 0) fail($sformatf("case file %s holds no experiment", path));
    endfunction
  endclass

endpackage
