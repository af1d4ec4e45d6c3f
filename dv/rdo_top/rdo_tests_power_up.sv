// Power-up in every release order, and fe resets overlapped by core resets
package rdo_tests_power_up_pkg;
  import ufd_rdo_pkg::*;
  import rdo_tb_pkg::*;
  import rdo_tb_env_pkg::*;
  import rdo_tests_reset_pkg::*;

  // Both resets low from time 0 for +low clk edges, then released together (+order=same), rst_n
  // first (+order=core) or fe_rst_n first (+order=fe), +lag edges of the first one's clock apart
  class test_power_up extends rdo_reset_test;
    longint fe_release;
    longint core_release;
    longint core_high;
    longint fe_plus_one;
    longint core_plus_one;
    bit     watching;
    bit     ready_rose;
    longint ready_rise_time;

    function new(rdo_env env);
      super.new(env);
      fe_release = 0;
      core_release = 0;
      core_high = 0;
      fe_plus_one = 0;
      core_plus_one = 0;
      watching = 1;
      ready_rose = 0;
      ready_rise_time = 0;
    endfunction

    // The first fe_clk edge samples the power-up value of result_axis_tready, so checks start
    // at the second. The flush ends after the later reset, so TREADY is low up to edge G + 1
    // and at every fe_clk edge up to edge H.
    task watch_fe();
      longint edges;
      int after;
      edges = 0;
      after = -1;
      forever begin
        bit must_be_low;
        @(posedge env.vif.fe_clk);
        edges++;
        if (after >= 0) after++;
        else if (env.vif.fe_rst_n) after = 0;
        if (after == 1) fe_plus_one = longint'($time);
        must_be_low = after <= 1 || core_high == 0 || longint'($time) <= core_high;
        if (edges < 2) continue;
        if (must_be_low) begin
          if (env.vif.result_axis_tready) begin
            rdo_log::fail(
                $sformatf(
                "result_axis_tready high at fe_clk edge %0d, before both resets ended", edges));
          end
        end else if (watching) begin
          if (env.vif.result_axis_tready && !ready_rose) begin
            ready_rose = 1;
            ready_rise_time = longint'($time);
          end else if (!env.vif.result_axis_tready && ready_rose) begin
            rdo_log::fail("result_axis_tready fell again after the power-up flush ended");
          end
        end
      end
    endtask

    task watch_core();
      int after;
      after = -1;
      while (after < 1) begin
        @(posedge env.vif.clk);
        if (after >= 0) after++;
        else if (env.vif.rst_n) after = 0;
        if (after == 0) core_high = longint'($time);
      end
      core_plus_one = longint'($time);
    endtask

    // The hold covers at least one edge of each clock, so that each domain samples its reset low
    task hold_both(int low);
      repeat (low) @(posedge env.vif.clk);
      while (env.vif.fe_cycle == 0) @(posedge env.vif.clk);
    endtask

    task release_fe();
      @(posedge env.vif.fe_clk);
      #1;
      env.vif.fe_rst_n = 1;
      fe_release = longint'($time);
    endtask

    // STATUS back to back from the first cycle after edge H + 1 until 40 clk cycles after the
    // later release and past the flush bound. Bit 20 is set while fe_rst_n is still low, clears
    // once and stays clear.
    task poll_status(output int reads, output int flush_reads);
      bit cleared;
      cleared = 0;
      reads = 0;
      flush_reads = 0;
      while (core_plus_one == 0) @(posedge env.vif.clk);
      #1;
      env.apb.aligned_time = longint'($time);
      forever begin
        bit [31:0] status;
        longint setup_time;
        bit past_bound;
        setup_time = longint'($time);
        env.apb.read(REG_STATUS, status);
        reads++;
        rdo_log::check((status & ~(32'd1 << STATUS_FLUSH)) == 0, $sformatf(
                       "STATUS %h after power-up shows more than a flush", status));
        if (fe_release == 0) begin
          rdo_log::check(status[STATUS_FLUSH], $sformatf(
                         "STATUS %h shows no flush while fe_rst_n is low", status));
        end
        if (status[STATUS_FLUSH]) begin
          flush_reads++;
          rdo_log::check(!cleared, "STATUS shows a second flush after the power-up flush ended");
        end else begin
          cleared = 1;
        end
        past_bound = fe_plus_one != 0 &&
            setup_time - (fe_plus_one > core_plus_one ? fe_plus_one : core_plus_one) >
            env.flush_bound_ps();
        if (past_bound) begin
          rdo_log::check(!status[STATUS_FLUSH], $sformatf(
                         "STATUS %h shows a flush past the bound of the power-up flush", status));
          if (longint'($time) - (fe_release > core_release ? fe_release : core_release) >=
              40 * longint'(env.vif.clk_ps)) begin
            break;
          end
        end
      end
    endtask

    // Calibration words before any write are left open by the specification. A random power-up
    // state gives them different values, and a uniform table means the run did not start from one.
    task read_fingerprint();
      bit [31:0] first;
      bit [31:0] value;
      bit [31:0] hash;
      bit uniform;
      uniform = 1;
      hash = 0;
      for (int qubit = 0; qubit < LANES; qubit++) begin
        for (int word = 0; word < CAL_WORDS; word++) begin
          env.apb.write(REG_CAL_ADDR, {22'd0, 1'b0, 7'(qubit), 2'(word)});
          env.apb.read(REG_CAL_DATA, value);
          if (qubit == 0 && word == 0) first = value;
          else if (value != first) uniform = 0;
          hash = {hash[30:0], hash[31]} ^ value;
        end
      end
      $display("power-up calibration fingerprint %h", hash);
      rdo_log::check(
          !uniform, $sformatf(
          "every calibration word reads %h before any write, not a random power-up state", first));
    endtask

    virtual task run();
      string  order;
      int     low;
      int     lag;
      int     reads;
      int     flush_reads;
      longint later;
      if (!$value$plusargs("order=%s", order)) order = "same";
      low = arg("low", 6);
      lag = order == "same" ? 0 : arg("lag", 2);
      env.all_codewords = 1;
      env.feedback_enable_percent = 100;
      env.launch();
      fork
        watch_fe();
        watch_core();
      join_none

      // Release
      hold_both(low);
      case (order)
        "same": begin
          #1;
          env.vif.fe_rst_n = 1;
          env.vif.rst_n = 1;
          fe_release = longint'($time);
          core_release = fe_release;
        end
        "core": begin
          #1;
          env.vif.rst_n = 1;
          core_release  = longint'($time);
          fork
            begin
              repeat (lag) @(posedge env.vif.clk);
              release_fe();
            end
          join_none
        end
        "fe": begin
          release_fe();
          repeat (lag) @(posedge env.vif.fe_clk);
          @(posedge env.vif.clk);
          #1;
          env.vif.rst_n = 1;
          core_release  = longint'($time);
        end
        default: rdo_log::fail($sformatf("no release order %s", order));
      endcase
      poll_status(reads, flush_reads);

      // One flush, within its bound, and nothing counted
      later = fe_plus_one > core_plus_one ? fe_plus_one : core_plus_one;
      rdo_log::check(flush_reads > 0, "STATUS never showed the power-up flush");
      rdo_log::check(ready_rose, "result_axis_tready never rose after power-up");
      rdo_log::check(
          ready_rise_time - later <= env.ready_bound_ps(), $sformatf(
          "result_axis_tready rose %0t after the later reset ended", ready_rise_time - later));
      env.worst_ready_back_ps = ready_rise_time - later;
      env.apb.expect_read(REG_FLAGS, 32'h0, "FLAGS after power-up");
      env.apb.expect_read(REG_FRAMING_ERRS, 32'h0, "FRAMING_ERRS after power-up");
      for (bit [7:0] offset = REG_READOUTS; offset <= REG_LOGICAL_RESULTS; offset += 4) begin
        env.apb.expect_read(offset, 0, "counter after power-up");
      end
      env.apb.expect_read(REG_LOGICAL, 0, "LOGICAL after power-up");
      read_fingerprint();

      // Readouts against the model
      env.source.gap_percent = arg("gap", 5);
      env.load_calibration(0.3);
      env.configure(1, 0);
      configure_after_reset();
      watching = 0;
      push_experiment(urange(2, 5));
      push_experiment(1);
      env.wait_quiet();
      rdo_log::check(
          env.scoreboard.logical_checked == 2, $sformatf(
          "%0d logical results after power-up, 2 experiments", env.scoreboard.logical_checked));
      env.finish($sformatf(
                 "power-up, resets low %0d clk edges, released %s, lag %0d, %0d STATUS reads, %0d with the flush",
                 low,
                 order,
                 lag,
                 reads,
                 flush_reads
                 ));
    endtask
  endclass

  // fe_rst_n pulses of 1 to 3 edges, each followed by a core reset of 1 to 4 edges at offsets of
  // 0 to 12 clk edges, first with the source idle and then with a readout in flight. With
  // +core=0 the pulse stands alone and counts one framing error.
  class test_fe_then_core extends rdo_reset_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    // TREADY must be low from edge F + 1 through G + 1
    task fe_pulse(int cycles);
      @(posedge env.vif.fe_clk);
      #1;
      env.vif.fe_rst_n = 0;
      fork
        begin
          @(posedge env.vif.fe_clk);
          repeat (cycles + 1) begin
            @(posedge env.vif.fe_clk);
            if (env.vif.result_axis_tready) begin
              rdo_log::fail("result_axis_tready high between edges F + 1 and G + 1");
            end
          end
        end
      join_none
      repeat (cycles) @(posedge env.vif.fe_clk);
      #1;
      env.vif.fe_rst_n = 1;
      env.resets_fe++;
    endtask

    virtual task run();
      bit with_core;
      int offsets;
      int flight_choice;
      int overlapped;
      int pulses;
      string how;
      with_core = 1'(arg("core", 1));
      offsets = arg("offsets", 13);
      flight_choice = arg("flight", -1);
      overlapped = 0;
      pulses = 0;
      env.scoreboard.feed_cut_at_reset = with_core;
      begin_test();
      env.apb.expect_read(REG_FLAGS, 32'h0, "FLAGS after power-up");

      for (int flight = 0; flight < 2; flight++) begin
        if (flight_choice >= 0 && flight != flight_choice) continue;
        for (int offset = 0; offset < offsets; offset++) begin
          int fe_cycles;
          int core_cycles;
          bit [31:0] status;
          bit [31:0] flags;
          longint done;
          fe_cycles   = arg("fe_cycles", 1 + offset % 3);
          core_cycles = arg("core_cycles", 1 + offset % 4);
          if (flight != 0) begin
            push_experiment(urange(2, 4));
            wait_mid_readout(urange(4, 90));
          end
          env.source.withdraw();
          pulses++;

          if (with_core) begin
            // Pulse, then the core reset
            fe_pulse(fe_cycles);
            repeat (offset) @(posedge env.vif.clk);
            env.source.drop_queue();
            fork
              begin
                @(negedge env.vif.rst_n);
                if (!env.vif.result_axis_tready) overlapped++;
              end
            join_none
            env.core_reset(core_cycles);
            done = longint'($time);
            env.wait_flush_bound(done);
            env.apb.expect_read(REG_STATUS, 32'h0, "STATUS after the flush and the core reset");
            env.apb.expect_read(REG_FLAGS, 32'h0, "FLAGS after the flush and the core reset");
            env.apb.expect_read(REG_FRAMING_ERRS, 32'h0,
                                "FRAMING_ERRS after the flush and the core reset");
            configure_after_reset();
          end else begin
            // Pulse alone
            fe_pulse(fe_cycles);
            @(posedge env.vif.fe_clk);
            @(posedge env.vif.fe_clk);
            done = longint'($time);
            env.ready_back(done);
            env.wait_flush_bound(done);
            env.apb.read(REG_STATUS, status);
            rdo_log::check(!status[STATUS_FLUSH], $sformatf(
                           "STATUS %h shows a flush past its bound", status));
            resync();
            env.apb.read(REG_FLAGS, flags);
            rdo_log::check(flags[FLAG_FRAMING], $sformatf(
                           "FLAGS %h without the framing error of the flush", flags));
            env.apb.expect_read(REG_FRAMING_ERRS, 32'h1, "FRAMING_ERRS after one flush");
            env.apb.write(REG_FLAGS, 32'(1 << FLAG_FRAMING));
            env.apb.write(REG_FRAMING_ERRS, 32'h0);
          end

          // Stray beats after the resets are dropped without an error, then readouts resume
          resync();
          env.source.push_stray(urange(1, 3));
          push_experiment(urange(1, 3));
          resync();
          env.apb.read(REG_FLAGS, flags);
          rdo_log::check(!flags[FLAG_FRAMING], $sformatf(
                         "FLAGS %h with a framing error after the resets ended", flags));
          env.apb.expect_read(REG_FRAMING_ERRS, 32'h0, "FRAMING_ERRS after the resets ended");
        end
      end

      push_experiment(urange(2, 5));
      push_experiment(urange(2, 5));
      env.wait_quiet();
      how = "alone";
      if (with_core) begin
        how = "each followed by a core reset";
        rdo_log::check(overlapped > 0, "no core reset began before the flush had ended");
        rdo_log::check(env.resets_core == pulses, "core resets missing");
      end
      rdo_log::check(env.resets_fe == pulses, "fe resets missing");
      if (flight_choice != 0) begin
        rdo_log::check(env.scoreboard.cut_readouts > 0, "no readout was cut by a flush");
      end
      env.finish($sformatf(
                 "%0d fe_rst_n pulses %s, %0d core resets begun while TREADY was low",
                 pulses,
                 how,
                 overlapped
                 ));
    endtask
  endclass

  function automatic rdo_test power_up_test(string name, rdo_env env);
    case (name)
      "power_up": begin
        test_power_up test;
        test = new(env);
        return test;
      end
      "fe_then_core": begin
        test_fe_then_core test;
        test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
