// Testbench environment: agents, resets, calibration, experiments and the end-of-test checks
package rdo_tb_env_pkg;
  import ufd_rdo_pkg::*;
  import rdo_tb_pkg::*;
  import rdo_tb_scoreboard_pkg::*;
  import rdo_tb_source_pkg::*;
  import rdo_tb_decoder_pkg::*;
  import rdo_tb_apb_pkg::*;

  class rdo_env;
    virtual rdo_tb_if        vif;
    rdo_scoreboard           scoreboard;
    rdo_source               source;
    rdo_round_sink           sink;
    rdo_decoder              decoder;
    rdo_apb                  apb;

    int                      seed;
    longint                  max_cycles;
    longint                  idle_limit;
    int                      rounds_pushed;
    int                      experiments_sent;
    int                      settings_used           [4];
    bit               [31:0] ctrl_value;
    bit               [31:0] codeword_value;

    // Calibration choices
    int                      leak_percent;
    int                      feedback_enable_percent;
    bit                      all_codewords;

    // Reset timing
    int                      resets_fe;
    int                      resets_core;
    longint                  worst_ready_back_ps;
    longint                  worst_ready_drop_ps;

    function new(virtual rdo_tb_if vif, int seed);
      this.vif = vif;
      this.seed = seed;
      scoreboard = new(vif);
      source = new(vif);
      sink = new(vif);
      decoder = new(vif);
      apb = new(vif, scoreboard);
      max_cycles = 4_000_000;
      idle_limit = 200_000;
      rounds_pushed = 0;
      experiments_sent = 0;
      settings_used = '{0, 0, 0, 0};
      ctrl_value = 0;
      codeword_value = 0;
      leak_percent = 0;
      feedback_enable_percent = 100;
      all_codewords = 0;
      resets_fe = 0;
      resets_core = 0;
      worst_ready_back_ps = 0;
      worst_ready_drop_ps = 0;
      if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 4_000_000;
    endfunction

    function longint slower_ps();
      return vif.fe_ps > vif.clk_ps ? longint'(vif.fe_ps) : longint'(vif.clk_ps);
    endfunction

    // Flush bound of the Reset table, after edge G + 1 or H + 1
    function longint flush_bound_ps();
      return FLUSH_BOUND_CYCLES * slower_ps();
    endfunction

    // The same bound as the fe_clk edges that sample TREADY see it
    function longint ready_bound_ps();
      return flush_bound_ps() + longint'(vif.fe_ps);
    endfunction

    // Waits for the first clk edge past the flush bound after the given time
    task wait_flush_bound(longint from);
      while (longint'($time) - from <= flush_bound_ps()) @(posedge vif.clk);
    endtask

    // Start-up: agents running, both resets applied from time 0 and released
    task start();
      launch();
      repeat (6) @(posedge vif.clk);
      power_up_fe();
      power_up_core();
      wait_ready(2000);
      repeat (4) @(posedge vif.clk);
    endtask

    task launch();
      rdo_tb_continue_on_error();
      fork
        scoreboard.run_fe();
        scoreboard.run_clk();
        source.run();
        sink.run();
        decoder.run();
        apb.run();
        watchdog();
      join_none
    endtask

    // Power-up releases fe_rst_n first. Two more fe_clk edges pass before rst_n goes high, so
    // the fe reset register is high before the core's at every clock ratio.
    task power_up_fe();
      @(posedge vif.fe_clk);
      #1;
      vif.fe_rst_n = 1;
      repeat (2) @(posedge vif.fe_clk);
    endtask

    task power_up_core();
      @(posedge vif.clk);
      #1;
      vif.rst_n = 1;
    endtask

    task watchdog();
      longint last_beats;
      longint last_change;
      last_beats  = -1;
      last_change = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.clk_cycle > max_cycles) begin
          rdo_log::fail($sformatf("watchdog: the test ran past %0d clk cycles", max_cycles));
        end
        if (source.beats_sent != last_beats || source.idle() || sink.hold_low) begin
          last_beats  = source.beats_sent;
          last_change = vif.clk_cycle;
        end else if (vif.clk_cycle - last_change > idle_limit) begin
          rdo_log::fail($sformatf(
                        "watchdog: no result beat accepted for %0d cycles, %0d queued",
                        idle_limit,
                        source.beats.size()
                        ));
        end
        if (rdo_tb_error_count() > 0) rdo_log::fail("an assertion failed, see above");
      end
    endtask

    task wait_ready(int limit);
      int edges;
      edges = 0;
      while (!vif.result_axis_tready) begin
        @(posedge vif.fe_clk);
        edges++;
        if (edges > limit) rdo_log::fail("result_axis_tready stays low after reset");
      end
    endtask

    task wait_clk(int cycles);
      repeat (cycles) @(posedge vif.clk);
    endtask

    // Calibration

    function bit [127:0] cal_entry(int kind, int qubit);
      bit [127:0] words;
      rdo_gen_cal_entry(kind, qubit, words);
      words[96+28] = leak_percent > 0;
      for (int state = 0; state < STATES; state++) begin
        words[96+29+state] = all_codewords || chance(feedback_enable_percent);
      end
      return words;
    endfunction

    task write_cal_entry(int kind, int qubit, bit [127:0] words);
      for (int word = 0; word < CAL_WORDS; word++) begin
        apb.write(REG_CAL_ADDR, {22'd0, 1'(kind), 7'(qubit), 2'(word)});
        apb.write(REG_CAL_DATA, words[32*word+:32]);
      end
    endtask

    task load_calibration(real spread);
      rdo_gen_init(seed, spread, real'(leak_percent) / 100.0);
      for (int kind = 0; kind < 2; kind++) begin
        for (int qubit = 0; qubit < qubits_of(kind); qubit++) begin
          write_cal_entry(kind, qubit, cal_entry(kind, qubit));
        end
      end
    endtask

    // CTRL and CODEWORDS; with all_codewords every codeword is nonzero, so feedback masks
    // show every result that arrived
    task configure(bit feedback, bit leak_value);
      ctrl_value = {29'd0, 1'b1, leak_value, feedback};
      codeword_value = 0;
      for (int index = 0; index < 2 * STATES; index++) begin
        codeword_value[4*index+:4] = all_codewords ? 4'(urange(1, 15)) : 4'(urange(0, 15));
      end
      apb.write(REG_CTRL, ctrl_value);
      apb.write(REG_CODEWORDS, codeword_value);
    endtask

    // Experiments

    task wait_round(int index);
      longint start;
      start = vif.clk_cycle;
      while (scoreboard.round_seen_time.size() <= index) begin
        @(posedge vif.clk);
        if (vif.clk_cycle - start > 400_000) begin
          rdo_log::fail(
              $sformatf(
              "round %0d never came out (%0d seen)", index, scoreboard.round_seen_time.size()));
        end
      end
    endtask

    function void push(int kind, bit first);
      void'(source.push_readout(kind, first, rdo_source::whole()));
      rounds_pushed++;
    endfunction

    // Every start beat gives one round, damaged or not
    function void push_shaped(int kind, bit first, readout_shape_t shape);
      void'(source.push_readout(kind, first, shape));
      rounds_pushed++;
    endfunction

    function readout_shape_t early(int beat);
      readout_shape_t shape;
      shape = rdo_source::whole();
      shape.early_last = beat;
      return shape;
    endfunction

    function readout_shape_t stopped(int beat);
      readout_shape_t shape;
      shape = rdo_source::whole();
      shape.stop_after = beat;
      return shape;
    endfunction

    function readout_shape_t no_last();
      readout_shape_t shape;
      shape = rdo_source::whole();
      shape.missing_last = 1;
      return shape;
    endfunction

    // One experiment of the given rounds with the NEXT_EXP already written. The next
    // experiment's settings are written once this one's first round is out.
    task experiment(int rounds, int next_basis, int next_mode, bit write_next);
      int opening;
      opening = rounds_pushed;
      if (rounds == 1) push(int'(KIND_DATA), 1);
      else push(int'(KIND_MEASURE), 1);
      if (write_next) begin
        wait_round(opening);
        apb.write(REG_NEXT_EXP, {30'd0, 1'(next_mode), 1'(next_basis)});
      end
      for (int round = 1; round < rounds - 1; round++) push(int'(KIND_MEASURE), 0);
      if (rounds > 1) push(int'(KIND_DATA), 0);
      experiments_sent++;
    endtask

    task run_experiments(int count, int min_rounds, int max_rounds);
      int basis;
      int mode;
      basis = urange(0, 1);
      mode  = urange(0, 1);
      apb.write(REG_NEXT_EXP, {30'd0, 1'(mode), 1'(basis)});
      for (int index = 0; index < count; index++) begin
        int combination;
        settings_used[2*mode+basis]++;
        combination = index < 3 ? (2 * mode + basis + 1 + index) % 4 : urange(0, 3);
        basis = combination % 2;
        mode = combination / 2;
        experiment(urange(min_rounds, max_rounds), basis, mode, 1);
        while (source.beats.size() > 600) @(posedge vif.clk);
      end
    endtask

    // Quiet point: nothing left to send, the decoder done, outputs still for a while
    task wait_quiet(int still_cycles = 300);
      longint start;
      int still;
      longint seen;
      start = vif.clk_cycle;
      still = 0;
      seen  = -1;
      while (still < still_cycles) begin
        longint activity;
        @(posedge vif.clk);
        activity = scoreboard.dut_feedback.size() + scoreboard.round_seen_time.size() +
            scoreboard.logical_checked + scoreboard.dut_logical.size() + source.beats_sent +
            scoreboard.events.size();
        if (source.idle() && decoder.idle() && activity == seen && vif.rst_n && vif.fe_rst_n) begin
          still++;
        end else begin
          still = 0;
        end
        seen = activity;
        if (vif.clk_cycle - start > 2_000_000) rdo_log::fail("the block never went quiet");
      end
      scoreboard.settle();
    endtask

    // Counters, flags and the last logical result against the model
    task check_registers();
      bit [31:0] value;
      bit [31:0] flags;
      for (int index = 0; index < TRACKED_COUNTERS; index++) begin
        apb.read(TRACKED_OFFSETS[index], value);
        rdo_log::check(value == rdo_model_register(int'(TRACKED_OFFSETS[index])), $sformatf(
                       "counter %h reads %0d, model %0d",
                       TRACKED_OFFSETS[index],
                       value,
                       rdo_model_register(
                           int'(TRACKED_OFFSETS[index])
                       )
                       ));
      end
      apb.read(REG_FLAGS, flags);
      rdo_log::check(flags == rdo_model_register(int'(REG_FLAGS)), $sformatf(
                     "FLAGS reads %h, model %h", flags, rdo_model_register(int'(REG_FLAGS))));
      apb.read(REG_LOGICAL, value);
      rdo_log::check(value == rdo_model_register(int'(REG_LOGICAL)), $sformatf(
                     "LOGICAL reads %h, model %h", value, rdo_model_register(int'(REG_LOGICAL))));
      wait_clk(2);
      rdo_log::check(
          vif.irq == ((flags & scoreboard.irq_enable) != 0), $sformatf(
          "irq %0d with FLAGS %h and IRQ_ENABLE %h", vif.irq, flags, scoreboard.irq_enable));
    endtask

    function int unsigned model_counter(bit [7:0] offset);
      return rdo_model_register(int'(offset));
    endfunction

    // Resets

    // rst_n low for the given number of clk edges, with the timing rules of both domains
    task core_reset(int cycles);
      longint reset_plus_one;
      longint release_plus_one;
      longint dropped_at;
      bit dropped;
      bit watching;
      @(posedge vif.clk);
      #1;
      vif.rst_n = 0;
      @(posedge vif.clk);
      reset_plus_one = longint'($time) + longint'(vif.clk_ps);
      dropped = 0;
      dropped_at = 0;
      watching = 1;
      fork
        begin
          while (!dropped) begin
            @(posedge vif.fe_clk);
            if (longint'($time) > reset_plus_one && !vif.result_axis_tready) begin
              dropped = 1;
              dropped_at = longint'($time);
            end
            if (longint'($time) > reset_plus_one + 20 * longint'(vif.fe_ps)) break;
          end
          watching = 0;
        end
      join_none
      repeat (cycles - 1) @(posedge vif.clk);
      #1;
      vif.rst_n = 1;
      @(posedge vif.clk);
      @(posedge vif.clk);
      release_plus_one = longint'($time);
      while (watching) @(posedge vif.fe_clk);
      if (!dropped) rdo_log::fail("result_axis_tready never dropped after the core reset");
      if (dropped_at - reset_plus_one > 5 * longint'(vif.fe_ps) + longint'(vif.fe_ps)) begin
        rdo_log::fail($sformatf(
                      "result_axis_tready dropped %0t after edge R + 1", dropped_at - reset_plus_one
                      ));
      end
      if (dropped_at - reset_plus_one > worst_ready_drop_ps) begin
        worst_ready_drop_ps = dropped_at - reset_plus_one;
      end
      ready_back(release_plus_one);
      resets_core++;
      rounds_pushed = 0;
    endtask

    // fe_rst_n low for the given number of fe_clk edges
    task fe_reset(int cycles);
      longint release_plus_one;
      @(posedge vif.fe_clk);
      #1;
      vif.fe_rst_n = 0;
      repeat (cycles) @(posedge vif.fe_clk);
      #1;
      vif.fe_rst_n = 1;
      @(posedge vif.fe_clk);
      @(posedge vif.fe_clk);
      release_plus_one = longint'($time);
      ready_back(release_plus_one);
      resets_fe++;
    endtask

    task ready_back(longint release_plus_one);
      longint bound;
      bound = ready_bound_ps();
      while (!vif.result_axis_tready) begin
        @(posedge vif.fe_clk);
        if (longint'($time) - release_plus_one > bound) begin
          rdo_log::fail($sformatf(
                        "result_axis_tready still low %0t after the reset ended",
                        longint'($time) - release_plus_one
                        ));
        end
      end
      if (longint'($time) - release_plus_one > worst_ready_back_ps) begin
        worst_ready_back_ps = longint'($time) - release_plus_one;
      end
    endtask

    // End of test: quiet, compared, registers checked, measurements printed
    task finish(string summary);
      wait_quiet();
      check_registers();
      scoreboard.report();
      $display(
          "source: %0d readouts, %0d results (%0d leaked), %0d cycles with TREADY low under a beat",
          source.readouts_sent, source.results_sent, source.leaked_sent, source.stall_cycles);
      $display(
          "decoder stand-in: %0d rounds, %0d experiments, %0d made-up finals, %0d trailers, %0d resets",
          decoder.rounds_taken, decoder.experiments, decoder.made_up, decoder.trailers_sent,
          decoder.resets_seen);
      $display("apb: %0d transfers, worst CAL_DATA wait %0d, worst shot log wait %0d",
               apb.accesses, apb.worst_cal_waits, apb.worst_shot_waits);
      $display(
          "resets: %0d fe, %0d core, TREADY back at worst %0t after release, dropped %0t after R + 1",
          resets_fe, resets_core, worst_ready_back_ps, worst_ready_drop_ps);
      $display("clocks: fe %0d ps, clk %0d ps, seed %0d, %0d clk cycles", vif.fe_ps, vif.clk_ps,
               seed, vif.clk_cycle);
      if (rdo_tb_error_count() > 0) rdo_log::fail("an assertion failed, see above");
      $display("%s", summary);
      if (!rdo_log::failed) $display("TEST PASSED");
      $finish;
      forever @(posedge vif.clk);
    endtask

  endclass

  // Base of every test
  class rdo_test;
    rdo_env env;
    string  variant;

    function new(rdo_env env);
      this.env = env;
      if (!$value$plusargs("variant=%s", variant)) variant = "";
    endfunction

    function int arg(string name, int fallback);
      int value;
      if ($value$plusargs({name, "=%d"}, value)) return value;
      return fallback;
    endfunction

    virtual task run();
      rdo_log::fail("test without a body");
    endtask

    // Common start: calibration, CTRL and CODEWORDS
    task setup(bit feedback, bit leak_value);
      env.start();
      env.load_calibration(real'(arg("spread_percent", 30)) / 100.0);
      env.configure(feedback, leak_value);
    endtask
  endclass

endpackage
