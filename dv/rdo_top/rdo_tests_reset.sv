// Reset tests: each domain alone and both, in mid-readout, with readouts cut at chosen beats,
// trailers owed, an access on every port in the first cycle after a reset, and power-up order
package rdo_tests_reset_pkg;
  import ufd_rdo_pkg::*;
  import rdo_tb_pkg::*;
  import rdo_tb_source_pkg::*;
  import rdo_tb_env_pkg::*;
  import rdo_tests_errors_pkg::*;

  class rdo_reset_test extends rdo_test;
    bit [31:0] next_exp;

    function new(rdo_env env);
      super.new(env);
    endfunction

    // Every codeword nonzero and every feedback enable set, so feedback masks show which
    // results of a cut readout reached the core
    task begin_test();
      env.all_codewords = 1;
      env.feedback_enable_percent = 100;
      env.source.gap_percent = arg("gap", 5);
      setup(1, 0);
      configure_after_reset();
    endtask

    task configure_after_reset(bit new_settings = 1);
      if (new_settings) next_exp = {30'd0, 1'(urange(0, 1)), 1'(urange(0, 1))};
      env.apb.write(REG_CTRL, env.ctrl_value);
      env.apb.write(REG_CODEWORDS, env.codeword_value);
      env.apb.write(REG_NEXT_EXP, next_exp);
    endtask

    function void push_experiment(int rounds);
      if (rounds == 1) begin
        env.push(KIND_DATA, 1);
        return;
      end
      env.push(KIND_MEASURE, 1);
      for (int round = 1; round < rounds - 1; round++) env.push(KIND_MEASURE, 0);
      env.push(KIND_DATA, 0);
    endfunction

    // Waits until the source holds a beat in the middle of a readout
    task wait_mid_readout(int beats_ahead);
      longint target;
      target = env.source.beats_sent + beats_ahead;
      while (env.source.beats_sent < target || !env.source.driving || env.source.holds_start()) begin
        @(posedge env.vif.fe_clk);
        #2;
      end
    endtask

    task resync();
      env.wait_quiet();
      env.rounds_pushed = env.scoreboard.round_seen_time.size();
    endtask

    // One reset of the chosen domains; the source withdraws its beat when fe_rst_n resets it
    task apply_reset(string which, int cycles, bit hold);
      case (which)
        "fe": begin
          if (!hold) env.source.withdraw();
          env.fe_reset(cycles);
        end
        "core": begin
          env.source.drop_queue();
          env.core_reset(cycles);
          configure_after_reset();
        end
        default: begin
          env.source.withdraw();
          fork
            env.fe_reset(cycles);
            env.core_reset(cycles);
          join
          configure_after_reset();
        end
      endcase
    endtask
  endclass

  // Resets of one domain or both in mid-readout, as one-cycle or long pulses
  class test_reset_domain extends rdo_reset_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      string which;
      int resets;
      int cycles;
      bit hold;
      if (!$value$plusargs("which=%s", which)) which = "fe";
      resets = arg("resets", 4);
      cycles = arg("cycles", 1);
      hold   = 1'(arg("hold", 0));
      begin_test();
      for (int count = 0; count < resets; count++) begin
        push_experiment(urange(3, 8));
        push_experiment(urange(1, 4));
        wait_mid_readout(urange(30, 200));
        apply_reset(which, cycles, hold);
        resync();
        if (hold) begin
          rdo_log::check(env.source.idle(), "the held readout did not resume");
        end
      end
      push_experiment(urange(2, 6));
      push_experiment(urange(2, 6));
      env.wait_quiet();
      if (which != "core") begin
        rdo_log::check(env.scoreboard.cut_readouts > 0, "no readout was cut by a flush");
      end
      if (which != "fe") begin
        rdo_log::check(env.scoreboard.dropped_readouts + env.scoreboard.expectations_dropped > 0,
                       "the core resets dropped nothing");
      end
      rdo_log::check(env.resets_fe + env.resets_core == resets * (which == "both" ? 2 : 1),
                     "resets missing");
      env.finish($sformatf(
                 "%0d %s resets of %0d cycles in mid-readout%s",
                 resets,
                 which,
                 cycles,
                 hold ? ", source holding its beat" : ""
                 ));
    endtask
  endclass

  // Readouts cut at chosen beats by TLAST or by a flush, checked against the model
  class test_cut extends rdo_reset_test;
    int beats[$];

    function new(rdo_env env);
      string text;
      super.new(env);
      if (!$value$plusargs("beats=%s", text)) text = "0_1_20_59";
      beat_list(text, beats);
    endfunction

    virtual task run();
      string how;
      int kind;
      int damaged_before;
      int planted;
      if (!$value$plusargs("how=%s", how)) how = "tlast";
      kind = arg("kind", 0);
      begin_test();
      env.apb.write(REG_NEXT_EXP, {30'd0, 1'(arg("mode", 0)), 1'(arg("basis", 0))});
      foreach (beats[index]) begin
        readout_shape_t shape;
        int beat;
        beat = beats[index];
        env.push(KIND_MEASURE, 1);
        env.push(KIND_MEASURE, 0);
        env.push(KIND_MEASURE, 0);
        if (how == "tlast") begin
          shape = beat < beats_of(kind) - 1 ? env.early(beat) : env.no_last();
          env.push_shaped(kind, 0, shape);
        end else begin
          env.push_shaped(kind, 0, env.stopped(beat));
          while (!env.source.idle()) @(posedge env.vif.fe_clk);
          repeat (urange(0, 3)) @(posedge env.vif.fe_clk);
          env.fe_reset(1);
          resync();
        end
        if (kind == int'(KIND_MEASURE)) begin
          env.push(KIND_MEASURE, 0);
          env.push(KIND_MEASURE, 0);
          env.push(KIND_DATA, 0);
        end
        resync();
      end
      damaged_before = int'(env.scoreboard.damaged_fed);
      rdo_log::check(env.scoreboard.damaged_fed + env.scoreboard.dropped_readouts == beats.size(),
                     $sformatf(
                     "%0d damaged and %0d dropped readouts, %0d cuts",
                     env.scoreboard.damaged_fed,
                     env.scoreboard.dropped_readouts,
                     beats.size()
                     ));
      // A cut on the last beat leaves TLAST missing, which counts an error of its own
      planted = beats.size();
      foreach (beats[index]) begin
        if (how == "flush" && beats[index] == beats_of(kind) - 1) planted++;
      end
      rdo_log::check(env.model_counter(REG_FRAMING_ERRS) == planted, $sformatf(
                     "%0d framing errors for %0d cuts, %0d expected",
                     env.model_counter(
                         REG_FRAMING_ERRS
                     ),
                     beats.size(),
                     planted
                     ));
      env.finish($sformatf(
                 "%0d %s readouts cut by %s, %0d damaged",
                 beats.size(),
                 kind != 0 ? "data" : "measure",
                 how,
                 damaged_before
                 ));
    endtask
  endclass

  // Back-to-back experiments of alternating basis and mode, the decoder's output late, and
  // NEXT_EXP written in every phase
  class test_back_to_back extends rdo_reset_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      int experiments;
      int phases[3];
      experiments = arg("experiments", 30);
      env.decoder.delay_min = arg("dec_min", 100);
      env.decoder.delay_max = arg("dec_max", 600);
      phases = '{0, 0, 0};
      begin_test();
      env.apb.write(REG_NEXT_EXP, 32'h0);
      for (int count = 0; count < experiments; count++) begin
        int rounds;
        int opening;
        int phase;
        bit [31:0] next_value;
        rounds = urange(1, arg("max_rounds", 5));
        next_value = {30'd0, 1'((count + 1) / 2 % 2), 1'((count + 1) % 2)};
        phase = urange(0, 2);
        phases[phase]++;
        opening = env.rounds_pushed;
        env.push(rounds == 1 ? KIND_DATA : KIND_MEASURE, 1);
        env.wait_round(opening);
        if (phase == 0) env.apb.write(REG_NEXT_EXP, next_value);
        for (int round = 1; round < rounds - 1; round++) env.push(KIND_MEASURE, 0);
        if (phase == 1) env.apb.write(REG_NEXT_EXP, next_value);
        if (rounds > 1) begin
          longint queued;
          queued = env.source.beats_sent + env.source.beats.size();
          env.push(KIND_DATA, 0);
          if (phase == 2) begin
            while (env.source.beats_sent <= queued) @(posedge env.vif.fe_clk);
          end
        end
        if (phase == 2 || rounds == 1) env.apb.write(REG_NEXT_EXP, next_value);
      end
      env.wait_quiet();
      rdo_log::check(
          env.scoreboard.logical_checked == experiments, $sformatf(
          "%0d logical results, %0d experiments", env.scoreboard.logical_checked, experiments));
      env.finish($sformatf(
                 "%0d experiments back to back, NEXT_EXP phases %0d/%0d/%0d",
                 experiments,
                 phases[0],
                 phases[1],
                 phases[2]
                 ));
    endtask
  endclass

  // A core reset with trailers owed and an experiment open, then a trailer with the wrong count
  class test_reset_owed extends rdo_reset_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      longint logical_before;
      env.decoder.delay_min = 300;
      env.decoder.delay_max = 900;
      begin_test();
      for (int count = 0; count < 5; count++) push_experiment(2);
      push_experiment(6);
      env.wait_round(9);
      wait_mid_readout(urange(10, 40));
      logical_before = env.scoreboard.logical_checked + env.scoreboard.dut_logical.size();
      rdo_log::check(env.decoder.jobs.size() + (env.decoder.beats.size() > 0) > 0,
                     "no trailer owed at the reset");
      apply_reset("core", arg("cycles", 2), 0);
      resync();
      rdo_log::check(env.scoreboard.expectations_dropped > 0, "the reset dropped no expectation");
      env.decoder.delay_min = 2;
      env.decoder.delay_max = 40;
      push_experiment(3);
      env.wait_quiet();
      env.decoder.count_offset_next = -1;
      push_experiment(4);
      push_experiment(2);
      env.wait_quiet();
      rdo_log::check(env.model_counter(REG_PAIRING_ERRS) == 1, "pairing error not counted");
      rdo_log::check(env.model_counter(REG_LOGICAL_RESULTS) == 3, "logical results after reset");
      env.finish($sformatf(
                 "core reset with trailers owed, %0d logical results before it", logical_before));
    endtask
  endclass

  // Each reset alone in mid-traffic, then a transfer on every port in the first cycle after it
  class test_first_access extends rdo_reset_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      string which;
      bit ready_seen;
      if (!$value$plusargs("which=%s", which)) which = "core";
      begin_test();
      push_experiment(6);
      wait_mid_readout(urange(40, 150));
      ready_seen = 0;
      if (which == "core") begin
        env.source.drop_queue();
        @(posedge env.vif.clk);
        #1;
        env.vif.rst_n = 0;
        repeat (arg("cycles", 2)) @(posedge env.vif.clk);
        #1;
        env.vif.rst_n = 1;
        @(posedge env.vif.clk);
        #2;
        env.decoder.orphan_trailer();
        push_experiment(2);
        @(posedge env.vif.clk);
        #1;
        env.apb.aligned_time = longint'($time);
        fork
          env.apb.write(REG_NEXT_EXP, next_exp);
          begin
            @(posedge env.vif.clk);
            ready_seen = env.vif.decoder_axis_tready && env.vif.decoder_axis_tvalid;
          end
        join
        rdo_log::check(env.apb.last_waits == 0, "wait state on the first access after reset");
        rdo_log::check(ready_seen, "decoder beat not taken in the first cycle after reset");
        env.resets_core++;
        env.rounds_pushed = 1;
        configure_after_reset(0);
      end else begin
        env.source.withdraw();
        @(posedge env.vif.fe_clk);
        #1;
        env.vif.fe_rst_n = 0;
        repeat (arg("cycles", 2)) @(posedge env.vif.fe_clk);
        #1;
        env.vif.fe_rst_n = 1;
        @(posedge env.vif.fe_clk);
        #2;
        push_experiment(2);
        env.decoder.extra_record();
        @(posedge env.vif.fe_clk);
        rdo_log::check(!env.source.driving || env.source.holds_start(),
                       "no start beat offered in the first cycle after the fe reset");
        env.apb.write(REG_IRQ_ENABLE, 32'h1);
        env.resets_fe++;
      end
      resync();
      push_experiment(3);
      env.wait_quiet();
      rdo_log::check(env.model_counter(REG_PAIRING_ERRS) == (which == "core" ? 1 : 0),
                     "pairing errors differ from the orphan trailers sent");
      rdo_log::check(env.scoreboard.decoder_beats_fed > 0, "no decoder beat checked");
      env.finish($sformatf("%s reset, every port used in the first cycle after it", which));
    endtask
  endclass

  // Power-up with rst_n released first. The core leaves reset while fe_rst_n is still low, but
  // the flush started while both resets were low, so it counts no framing error.
  class test_power_up_core_first extends rdo_reset_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      bit [31:0] status;
      longint    release_plus_one;
      env.all_codewords = 1;
      env.feedback_enable_percent = 100;
      env.launch();
      repeat (6) @(posedge env.vif.clk);
      env.power_up_core();
      repeat (arg("hold", 20)) @(posedge env.vif.clk);

      // Core out of reset, fe domain still in it
      rdo_log::check(!env.vif.result_axis_tready, "result_axis_tready high while fe_rst_n is low");
      env.apb.read(REG_STATUS, status);
      rdo_log::check(status[STATUS_FLUSH] == 1'b1, $sformatf(
                     "STATUS %h shows no flush while fe_rst_n is low", status));

      // The core side of the flush may end after result_axis_tready rises, so STATUS is read
      // once the flush's own bound has passed
      env.power_up_fe();
      release_plus_one = longint'($time);
      env.ready_back(release_plus_one);
      env.wait_flush_bound(release_plus_one);
      env.apb.read(REG_STATUS, status);
      rdo_log::check(status[STATUS_FLUSH] == 1'b0, $sformatf(
                     "STATUS %h shows a flush past its bound after fe_rst_n was released", status));
      env.apb.expect_read(REG_FLAGS, 32'h0, "after power-up with rst_n first");
      for (bit [7:0] offset = REG_READOUTS; offset <= REG_LOGICAL_RESULTS; offset += 4) begin
        env.apb.expect_read(offset, 0, "after power-up with rst_n first");
      end

      // The block then runs as usual
      env.source.gap_percent = arg("gap", 5);
      env.load_calibration(0.3);
      env.configure(1, 0);
      configure_after_reset();
      push_experiment(urange(2, 5));
      push_experiment(1);
      env.wait_quiet();
      rdo_log::check(
          env.scoreboard.logical_checked == 2, $sformatf(
          "%0d logical results after power-up, 2 experiments", env.scoreboard.logical_checked));
      env.finish($sformatf("power-up with fe_rst_n low %0d clk edges past rst_n", arg("hold", 20)));
    endtask
  endclass

  function automatic rdo_test reset_test(string name, rdo_env env);
    case (name)
      "reset_domain": begin
        test_reset_domain test;
        test = new(env);
        return test;
      end
      "cut": begin
        test_cut test;
        test = new(env);
        return test;
      end
      "back_to_back": begin
        test_back_to_back test;
        test = new(env);
        return test;
      end
      "reset_owed": begin
        test_reset_owed test;
        test = new(env);
        return test;
      end
      "first_access": begin
        test_first_access test;
        test = new(env);
        return test;
      end
      "power_up_core_first": begin
        test_power_up_core_first test;
        test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
