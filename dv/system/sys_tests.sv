// Tests of the readout block feeding the decoder
package sys_tests_pkg;
  import ufd_rdo_pkg::*;
  import sys_tb_pkg::*;
  import sys_stimulus_pkg::*;
  import sys_scoreboard_pkg::*;
  import sys_drivers_pkg::*;
  import sys_env_pkg::*;

  typedef int int_queue_t[$];

  typedef struct {
    int rounds;
    int basis;
    int mode;
  } plan_entry_t;

  class sys_test;
    sys_env      env;
    string       name;
    plan_entry_t plan             [$];
    longint      rounds_planned;

    // Disturbances, by plan index
    int          cut_at           [$];
    int          reset_at         [$];
    int          cut_data_percent;
    int          pause_percent;
    int          cut_cycles_max;
    int          reset_cycles_max;
    int          fixed_reset_beat;
    int          fixed_cut_beat;

    function new(sys_env env, string name);
      this.env = env;
      this.name = name;
      rounds_planned = 0;
      fixed_reset_beat = -1;
      if (!$value$plusargs("cut_data=%d", cut_data_percent)) cut_data_percent = 25;
      if (!$value$plusargs("pause=%d", pause_percent)) pause_percent = 30;
      if (!$value$plusargs("cut_cycles=%d", cut_cycles_max)) cut_cycles_max = 30;
      if (!$value$plusargs("reset_cycles=%d", reset_cycles_max)) reset_cycles_max = 20;
      if (!$value$plusargs("cut_beat=%d", fixed_cut_beat)) fixed_cut_beat = 0;
    endfunction

    // Every length in both bases and both reset modes, once per pass, in random order
    function void plan_sweep();
      string lengths;
      int passes;
      int_queue_t values;
      if (!$value$plusargs("lengths=%s", lengths)) lengths = "1_5_11_12_22_23_33_40";
      if (!$value$plusargs("passes=%d", passes)) passes = 1;
      values = parse_list(lengths);
      for (int pass = 0; pass < passes; pass++) begin
        foreach (values[index]) begin
          for (int basis = 0; basis < 2; basis++) begin
            for (int mode = 0; mode < 2; mode++) add(values[index], basis, mode);
          end
        end
      end
      plan.shuffle();
    endfunction

    function void plan_random();
      int experiments;
      int min_rounds;
      int max_rounds;
      if (!$value$plusargs("experiments=%d", experiments)) experiments = 40;
      if (!$value$plusargs("min_rounds=%d", min_rounds)) min_rounds = 1;
      if (!$value$plusargs("max_rounds=%d", max_rounds)) max_rounds = 40;
      for (int index = 0; index < experiments; index++) begin
        add(urange(min_rounds, max_rounds), urange(0, 1), urange(0, 1));
      end
    endfunction

    // A core reset inside an experiment, then experiments without measure-qubit reset, whose
    // first readout takes o(-1) = 0 however the reset left the stored outcomes
    function void plan_reset_at_beat();
      int repeats;
      if (!$value$plusargs("repeats=%d", repeats)) repeats = 4;
      for (int index = 0; index < repeats; index++) begin
        add(urange(4, 12), urange(0, 1), urange(0, 1));
        add(urange(3, 8), urange(0, 1), int'(MODE_NO_RESET));
        add(urange(3, 8), urange(0, 1), int'(MODE_NO_RESET));
        reset_at.push_back(3 * index);
      end
      if (!$value$plusargs("reset_beat=%d", fixed_reset_beat)) fixed_reset_beat = -1;
    endfunction

    function void add(int rounds, int basis, int mode);
      plan_entry_t entry;
      entry.rounds = rounds;
      entry.basis  = basis;
      entry.mode   = mode;
      plan.push_back(entry);
      rounds_planned += longint'(rounds);
    endfunction

    function int_queue_t parse_list(string text);
      int_queue_t values;
      int start = 0;
      for (int index = 0; index <= text.len(); index++) begin
        if (index == text.len() || text[index] == "_") begin
          values.push_back(text.substr(start, index - 1).atoi());
          start = index + 1;
        end
      end
      return values;
    endfunction

    // Disturbed experiments are spread out and never the last one, so that a clean experiment
    // follows each of them
    function void choose_disturbed(ref int chosen[$], int count);
      int candidates[$];
      for (int index = 0; index < plan.size() - 1; index++) begin
        if (index % 2 == 1) candidates.push_back(index);
      end
      candidates.shuffle();
      if (count > candidates.size()) count = candidates.size();
      for (int index = 0; index < count; index++) chosen.push_back(candidates[index]);
    endfunction

    function void arm_cut(sys_experiment experiment);
      sys_source source = env.source;
      bit data = experiment.rounds == 1 || chance(cut_data_percent);
      source.cut_armed = 1;
      source.cut_experiment = experiment.id;
      source.cut_round = data ? experiment.rounds - 1 : urange(0, experiment.rounds - 2);
      source.cut_beat = urange(1, beats_of(data ? int'(KIND_DATA) : int'(KIND_MEASURE)) - 1);
      source.cut_cycles = urange(1, cut_cycles_max);
      source.cut_pause = chance(pause_percent);
      if (fixed_cut_beat > 0) source.cut_beat = fixed_cut_beat;
    endfunction

    function void arm_reset(sys_experiment experiment);
      sys_source source = env.source;
      source.reset_armed = 1;
      source.reset_experiment = experiment.id;
      source.reset_round = urange(0, experiment.rounds - 1);
      source.reset_beat = urange(
          0,
          beats_of(
              source.reset_round == experiment.rounds - 1 ?
                                             int'(KIND_DATA) : int'(KIND_MEASURE)) - 1
      );
      source.reset_cycles = urange(1, reset_cycles_max);
      if (fixed_reset_beat >= 0) begin
        source.reset_round = urange(1, experiment.rounds - 2);
        source.reset_beat  = fixed_reset_beat;
      end
    endfunction

    task run_plan();
      bit aborted;
      bit after_reset = 0;
      foreach (plan[index]) begin
        sys_experiment experiment = env.make_experiment(
            plan[index].rounds, plan[index].basis, plan[index].mode
        );
        if (index inside {cut_at}) arm_cut(experiment);
        if (index inside {reset_at}) arm_reset(experiment);
        experiment.after_reset = after_reset;
        env.run_experiment(experiment, aborted);

        // The first experiment after a core reset gives its result before the next disturbance,
        // whose reset would drop it otherwise
        if (after_reset) env.drain();
        after_reset = aborted;
      end
      env.finish();
    endtask

    task run();
      int disturbances;
      env.start();
      case (name)
        "sweep": plan_sweep();
        "random": plan_random();
        "fe_cut", "core_reset": begin
          plan_random();
          if (!$value$plusargs("disturbances=%d", disturbances)) disturbances = 4;
          if (name == "fe_cut") choose_disturbed(cut_at, disturbances);
          else choose_disturbed(reset_at, disturbances);
        end
        "reset_at_beat": plan_reset_at_beat();
        default: sys_log::fail($sformatf("no test named %s", name));
      endcase
      sys_log::note($sformatf("%s: %0d experiments, %0d rounds", name, plan.size(), rounds_planned
                    ));
      run_plan();
      judge();
    endtask

    // Pass only when every planned experiment, round, record and result was seen and checked
    function void judge();
      sys_scoreboard board = env.scoreboard;
      sys_source source = env.source;
      int expected_cuts = cut_at.size();
      int expected_resets = reset_at.size();
      sys_log::check(env.experiments_run == plan.size(), "not every planned experiment ran");
      sys_log::check(source.cuts_done == longint'(expected_cuts), $sformatf(
                     "%0d front-end resets of %0d planned", source.cuts_done, expected_cuts));
      sys_log::check(source.resets_done == longint'(expected_resets), $sformatf(
                     "%0d core resets of %0d planned", source.resets_done, expected_resets));
      sys_log::check(
          board.logical_matched > 0 && board.rounds_matched > 0 &&
                     board.records_seen > 0 && board.rounds_independent > 0 &&
                     board.final_rounds_checked > 0,
          {"too little was checked: ", board.count_line()});
      if (expected_cuts == 0 && expected_resets == 0) begin
        sys_log::check(
            board.rounds_matched == rounds_planned && board.records_seen == rounds_planned,
            $sformatf(
            "%0d rounds planned, %0d matched, %0d decoder records",
            rounds_planned,
            board.rounds_matched,
            board.records_seen
            ));
        sys_log::check(
            board.logical_matched == longint'(plan.size()) &&
                       board.trailers_seen == longint'(plan.size()) &&
                       board.clean_results + board.decoder_error_results == longint'(plan.size()),
            $sformatf(
            "%0d experiments, %0d logical results, %0d trailers, %0d clean",
            plan.size(),
            board.logical_matched,
            board.trailers_seen,
            board.clean_results
            ));
      end
      if (expected_resets > 0) begin
        sys_log::check(board.results_after_reset == longint'(expected_resets), $sformatf(
                       "%0d clean results right after a core reset, %0d resets",
                       board.results_after_reset,
                       expected_resets
                       ));
      end
      if (sys_log::failed) return;
      sys_log::passed = 1;
      $display(
          "TEST PASSED: %s, %0d experiments, %0d rounds, %0d records, %0d logical results, %0d checks",
          name, plan.size(), board.rounds_matched, board.records_seen, board.logical_matched,
          sys_log::checks);
      $finish;
    endfunction
  endclass

endpackage
