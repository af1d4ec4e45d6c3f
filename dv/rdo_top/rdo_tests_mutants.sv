// Directed tests for round assembler and receiver cases that the random traffic rarely reaches
package rdo_tests_mutants_pkg;
  import ufd_rdo_pkg::*;
  import rdo_tb_pkg::*;
  import rdo_tb_source_pkg::*;
  import rdo_tb_env_pkg::*;
  import rdo_tests_reset_pkg::*;

  // Short pulses of rst_n while one-beat readouts stream in. Each such readout is a single group
  // with both start and finish set, and a short reset leaves up to three of them in the
  // discriminator pipeline with valid low. The round assembler must ignore them, so the readouts
  // in flight give no round.
  class test_reset_short extends rdo_reset_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    function void push_short_experiment(int readouts);
      env.push_shaped(KIND_MEASURE, 1, env.early(0));
      for (int readout = 1; readout < readouts; readout++) begin
        env.push_shaped(KIND_MEASURE, 0, env.early(0));
      end
      env.push(KIND_DATA, 0);
    endfunction

    virtual task run();
      int resets;
      int cycles;
      longint target;
      resets = arg("resets", 12);
      cycles = arg("cycles", 1);
      begin_test();

      for (int count = 0; count < resets; count++) begin
        push_short_experiment(urange(30, 60));
        target = env.source.beats_sent + longint'(urange(8, 40));
        while (env.source.beats_sent < target) @(posedge env.vif.clk);

        // Hold the source back so that no beat is pending across the reset. A beat accepted
        // just after it could race the NEXT_EXP write that follows the reset. The crossing FIFO
        // still holds a backlog behind admission, so groups keep entering the pipeline.
        rdo_log::check(!env.source.idle(), "the short readouts drained before the reset");
        env.source.paused = 1;
        while (env.source.driving) @(posedge env.vif.fe_clk);
        repeat (urange(0, 3)) @(posedge env.vif.clk);
        apply_reset("core", cycles, 0);
        env.source.paused = 0;
        resync();
      end

      // Whole experiments afterwards
      push_experiment(urange(2, 6));
      push_experiment(urange(2, 6));
      env.wait_quiet();
      rdo_log::check(env.scoreboard.dropped_readouts + env.scoreboard.expectations_dropped > 0,
                     "the core resets dropped nothing");
      rdo_log::check(env.resets_core == resets, "resets missing");
      env.finish($sformatf(
                 "%0d core resets of %0d cycles among single-group readouts", resets, cycles));
    endtask
  endclass

  function automatic rdo_test mutant_test(string name, rdo_env env);
    case (name)
      "reset_short": begin
        test_reset_short test;
        test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
