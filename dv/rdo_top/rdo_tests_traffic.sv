// Traffic tests: random experiments, backpressure and the rate run
package rdo_tests_traffic_pkg;
  import ufd_rdo_pkg::*;
  import rdo_tb_pkg::*;
  import rdo_tb_source_pkg::*;
  import rdo_tb_env_pkg::*;

  // Random experiments of random length, basis and reset mode
  class test_random extends rdo_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      int experiments;
      int feedback;
      int stall;
      int window;
      experiments = arg("experiments", 20);
      feedback = arg("feedback", 1);
      stall = arg("stall", 0);
      window = arg("stall_window", 0);
      env.leak_percent = arg("leak", 0);
      env.feedback_enable_percent = arg("fb_enable", 100);
      env.source.gap_percent = arg("gap", 0);
      env.source.gap_max = arg("gap_max", 3);
      env.sink.stall_percent = stall;
      env.sink.stall_window = window;
      env.decoder.delay_min = arg("dec_min", 2);
      env.decoder.delay_max = arg("dec_max", 60);
      env.scoreboard.check_latency = stall == 0 && window == 0;
      setup(1'(feedback), 1'(arg("leak_value", 0)));
      env.run_experiments(experiments, arg("min_rounds", 1), arg("max_rounds", 40));
      env.wait_quiet();
      rdo_log::check(
          env.scoreboard.rounds_checked == longint'(env.rounds_pushed), $sformatf(
          "%0d rounds checked, %0d sent", env.scoreboard.rounds_checked, env.rounds_pushed));
      rdo_log::check(
          env.scoreboard.logical_checked == longint'(experiments), $sformatf(
          "%0d logical results, %0d experiments", env.scoreboard.logical_checked, experiments));
      rdo_log::check(env.model_counter(REG_LOGICAL_RESULTS) == experiments,
                     "model LOGICAL_RESULTS differs from the experiments sent");
      rdo_log::check(env.model_counter(REG_FRAMING_ERRS) == 0 && env.model_counter(REG_SEQUENCE_ERRS
                     ) == 0 && env.model_counter(REG_PAIRING_ERRS) == 0,
                     "error counted in clean traffic");
      if (experiments >= 12) begin
        foreach (env.settings_used[index]) begin
          rdo_log::check(env.settings_used[index] > 0, $sformatf(
                         "no experiment in basis %0d and reset mode %0d", index % 2, index / 2));
        end
      end
      if (feedback != 0) begin
        rdo_log::check(env.scoreboard.feedback_checked > 0, "no feedback beat checked");
        rdo_log::check(env.model_counter(REG_CODEWORDS_SENT) > 0, "no codeword sent");
      end
      if (env.leak_percent > 0) begin
        rdo_log::check(env.model_counter(REG_RESULTS_LEAKED) > 0, "no result read as leaked");
      end
      env.finish($sformatf(
                 "%0d experiments, %0d rounds, basis and mode X/reset %0d, Z/reset %0d, X/no reset %0d, Z/no reset %0d",
                 experiments,
                 env.rounds_pushed,
                 env.settings_used[0],
                 env.settings_used[1],
                 env.settings_used[2],
                 env.settings_used[3]
                 ));
    endtask
  endclass

  // Rounds held back while readouts keep arriving: admission stops, TREADY drops, nothing lost
  class test_backpressure extends rdo_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      int experiments;
      bit [31:0] stalls;
      experiments = arg("experiments", 12);
      env.sink.stall_percent = arg("stall", 40);
      env.sink.stall_window = arg("stall_window", 300);
      env.decoder.delay_min = 5;
      env.decoder.delay_max = 200;
      env.source.count_stalls = 1;
      setup(1, 0);
      fork
        env.run_experiments(experiments, 2, 20);
        begin
          // One long hold of the round output in mid-run
          env.wait_clk(arg("hold_after", 600));
          env.sink.hold_low = 1;
          env.wait_clk(arg("hold", 1500));
          env.sink.hold_low = 0;
        end
      join
      env.wait_quiet();
      env.apb.read(REG_STALL_CYCLES, stalls);
      rdo_log::check(env.source.stall_cycles > 0, "result_axis_tready never dropped");
      rdo_log::check(stalls > 0, "STALL_CYCLES stayed 0 under backpressure");
      rdo_log::check(env.scoreboard.rounds_checked == longint'(env.rounds_pushed),
                     "rounds lost under backpressure");
      rdo_log::check(env.scoreboard.logical_checked == longint'(experiments),
                     "logical results lost under backpressure");
      env.finish($sformatf(
                 "%0d cycles with TREADY low under a beat, STALL_CYCLES %0d",
                 env.source.stall_cycles,
                 stalls
                 ));
    endtask
  endclass

  // A measure readout every 64 clk cycles at full rate, the data readout straight after the
  // last one of each experiment
  class test_rate extends rdo_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      int readouts;
      int rounds;
      int sent;
      int slot;
      longint start;
      readouts = arg("readouts", 300);
      rounds = arg("rounds", 10);
      env.source.gap_percent = 0;
      env.source.count_stalls = 1;
      env.scoreboard.check_latency = 1;
      env.decoder.delay_min = 2;
      env.decoder.delay_max = 30;
      setup(1, 0);
      env.apb.write(REG_NEXT_EXP, 32'd0);
      sent  = 0;
      slot  = 0;
      start = ports_cycle();
      while (sent < readouts) begin
        for (int round = 0; round < rounds - 1 && sent < readouts; round++) begin
          while (ports_cycle() < start + 64 * slot) @(posedge env.vif.clk);
          slot++;
          env.push(int'(KIND_MEASURE), round == 0);
          sent++;
          if (round == rounds / 2) begin
            fork
              env.apb.write(REG_NEXT_EXP, {30'd0, 1'(urange(0, 1)), 1'(urange(0, 1))});
            join_none
          end
        end
        if (sent < readouts) begin
          env.push(int'(KIND_DATA), 0);
          sent++;
        end
      end
      env.wait_quiet();
      rdo_log::check(env.source.stall_cycles == 0, $sformatf(
                     "result_axis_tready low under a beat for %0d cycles", env.source.stall_cycles
                     ));
      rdo_log::check(env.scoreboard.rounds_checked == longint'(readouts), $sformatf(
                     "%0d rounds checked, %0d readouts", env.scoreboard.rounds_checked, readouts));
      rdo_log::check(env.scoreboard.feedback_checked > longint'(readouts) * 29,
                     "feedback beats missing in the rate run");
      env.finish($sformatf(
                 "rate run: %0d readouts, worst feedback %0d, worst round %0d cycles",
                 readouts,
                 env.scoreboard.worst_feedback_cycles,
                 env.scoreboard.worst_round_cycles
                 ));
    endtask

    function longint ports_cycle();
      return env.vif.clk_cycle;
    endfunction
  endclass

  // FEEDBACK_EN cleared and set again between readouts, at quiet points only
  class test_feedback_toggle extends rdo_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      int rounds;
      env.feedback_enable_percent = arg("fb_enable", 70);
      setup(1, 0);
      env.apb.write(REG_NEXT_EXP, 32'h0);
      rounds = arg("rounds", 6);
      for (int round = 0; round < rounds; round++) begin
        longint target;
        if (arg("mid", 0) == 0) begin
          env.apb.write(REG_CTRL, {29'd0, 1'b1, 1'b0, 1'(round % 2)});
          env.wait_clk(arg("pause", 20));
        end
        target = env.source.beats_sent + urange(2, 50);
        if (round == rounds - 1) env.push(KIND_DATA, 0);
        else env.push(KIND_MEASURE, round == 0);
        if (arg("mid", 0) != 0) begin
          while (env.source.beats_sent < target) @(posedge env.vif.fe_clk);
          env.apb.write(REG_CTRL, {29'd0, 1'b1, 1'b0, 1'(round % 2)});
        end
        env.wait_quiet();
      end
      rdo_log::check(env.scoreboard.feedback_checked > 0, "no feedback beat checked");
      env.finish($sformatf("FEEDBACK_EN toggled %0d times between readouts", rounds));
    endtask
  endclass

  // The block alone: rounds dropped, logical results straight from the pairing entries,
  // decoder beats taken and ignored; then the decoder enabled again
  class test_no_decoder extends rdo_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      int experiments;
      experiments = arg("experiments", 10);
      setup(1, 0);
      env.apb.write(REG_CTRL, 32'h1);
      env.apb.write(REG_NEXT_EXP, {30'd0, 1'(urange(0, 1)), 1'(urange(0, 1))});
      for (int count = 0; count < experiments; count++) begin
        int rounds;
        rounds = urange(1, 8);
        if (rounds == 1) void'(env.source.push_readout(KIND_DATA, 1, rdo_source::whole()));
        else begin
          void'(env.source.push_readout(KIND_MEASURE, 1, rdo_source::whole()));
          for (int round = 2; round < rounds; round++) begin
            void'(env.source.push_readout(KIND_MEASURE, 0, rdo_source::whole()));
          end
          void'(env.source.push_readout(KIND_DATA, 0, rdo_source::whole()));
        end
      end
      env.decoder.orphan_trailer();
      env.wait_quiet();
      rdo_log::check(env.scoreboard.rounds_checked == 0, "rounds sent with DECODER_EN clear");
      rdo_log::check(env.scoreboard.logical_checked == experiments, $sformatf(
                     "%0d logical results without the decoder, %0d experiments",
                     env.scoreboard.logical_checked,
                     experiments
                     ));
      rdo_log::check(env.model_counter(REG_PAIRING_ERRS) == 0,
                     "a decoder beat counted with DECODER_EN clear");
      env.check_registers();
      env.apb.write(REG_CTRL, 32'h5);
      env.rounds_pushed = 0;
      env.run_experiments(2, 2, 5);
      env.wait_quiet();
      rdo_log::check(env.scoreboard.rounds_checked == env.rounds_pushed,
                     "rounds missing after DECODER_EN was set again");
      env.finish($sformatf("%0d experiments without the decoder, then 2 with it", experiments));
    endtask
  endclass

  function automatic rdo_test traffic_test(string name, rdo_env env);
    case (name)
      "random": begin
        test_random test;
        test = new(env);
        return test;
      end
      "backpressure": begin
        test_backpressure test;
        test = new(env);
        return test;
      end
      "feedback_toggle": begin
        test_feedback_toggle test;
        test = new(env);
        return test;
      end
      "no_decoder": begin
        test_no_decoder test;
        test = new(env);
        return test;
      end
      "rate": begin
        test_rate test;
        test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
