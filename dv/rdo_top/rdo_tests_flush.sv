// Crossing FIFO flushes: fe_rst_n pulses alone, in pairs and after a core reset
package rdo_tests_flush_pkg;
  import ufd_rdo_pkg::*;
  import rdo_tb_pkg::*;
  import rdo_tb_env_pkg::*;
  import rdo_tests_reset_pkg::*;

  // One STATUS read, with the clk edge after which the register held the value read
  typedef struct {
    longint    edge_ps;
    bit [31:0] value;
  } status_read_t;

  typedef struct {
    longint time_ps;
    bit     ready;
  } ready_sample_t;

  // STATUS bits that read 0 with no experiment open and nothing buffered or owed
  localparam bit [31:0] STATUS_IDLE_MASK = 32'h0003_1F09;

  typedef enum int {
    LANDS_INSIDE,
    LANDS_NEAR,
    LANDS_AFTER
  } landing_e;

  // One trial of a sweep as the checks and the summary need it
  typedef struct {
    int     offset;
    longint from_ps;
    longint pulse_ps;
    int     errors;
    int     runs;
    bit     gap_before;
    longint arrival_ps;
    longint end_ps;
  } trial_t;

  class rdo_flush_test extends rdo_reset_test;
    status_read_t  trace       [$];
    ready_sample_t ready       [$];
    bit            polling;
    bit            poll_done;

    // Edges F and G of the last pulse
    longint        edge_f;
    longint        edge_g;
    bit            pulse_done;

    // Lone flushes: latest arrival on STATUS and earliest end, both from edge F
    longint        arrival_max;
    longint        end_min;
    longint        arrival_min;
    longint        end_max;
    int            lone_flushes;

    function new(rdo_env env);
      super.new(env);
      polling = 0;
      poll_done = 1;
      pulse_done = 0;
      arrival_max = 0;
      end_min = 64'h7FFF_FFFF_FFFF;
      arrival_min = 64'h7FFF_FFFF_FFFF;
      end_max = 0;
      lone_flushes = 0;
    endfunction

    function longint clk_ps();
      return longint'(env.vif.clk_ps);
    endfunction

    function longint fe_ps();
      return longint'(env.vif.fe_ps);
    endfunction

    // The phases that a sweep does not try can move an arrival or an end by a cycle of each clock
    function longint slack_ps();
      return clk_ps() + fe_ps();
    endfunction

    // Samplers

    task sample_ready();
      forever begin
        ready_sample_t sample;
        @(posedge env.vif.fe_clk);
        sample.time_ps = longint'($time);
        sample.ready = env.vif.result_axis_tready;
        ready.push_back(sample);
      end
    endtask

    // STATUS back to back, the first setup phase in the cycle after the first clk edge at or
    // after first_edge
    task poll_status(longint first_edge);
      do @(posedge env.vif.clk); while (longint'($time) < first_edge);
      #1;
      env.apb.aligned_time = longint'($time);
      while (polling) begin
        status_read_t entry;
        bit [31:0] value;
        entry.edge_ps = longint'($time) - 1;
        env.apb.read(REG_STATUS, value);
        entry.value = value;
        trace.push_back(entry);
      end
      poll_done = 1;
    endtask

    task start_poll(longint first_edge);
      trace.delete();
      polling   = 1;
      poll_done = 0;
      fork
        poll_status(first_edge);
      join_none
    endtask

    task stop_poll();
      polling = 0;
      while (!poll_done) @(posedge env.vif.clk);
    endtask

    task wait_until(longint time_ps);
      while (longint'($time) < time_ps) @(posedge env.vif.clk);
    endtask

    // Resets

    // fe_rst_n low for the given fe_clk edges, starting after the next edge
    task pulse(int cycles);
      pulse_done = 0;
      env.source.withdraw();
      @(posedge env.vif.fe_clk);
      #1;
      env.vif.fe_rst_n = 0;
      edge_f = longint'($time) - 1 + fe_ps();
      repeat (cycles) @(posedge env.vif.fe_clk);
      #1;
      env.vif.fe_rst_n = 1;
      edge_g = longint'($time) - 1 + fe_ps();
      env.resets_fe++;
      pulse_done = 1;
    endtask

    // The pulse starts after the first fe_clk edge at or after the given time
    task pulse_at(longint time_ps, int cycles);
      pulse_done = 0;
      while (longint'($time) + fe_ps() < time_ps) @(posedge env.vif.fe_clk);
      pulse(cycles);
    endtask

    // Trace checks

    function int flush_runs();
      int runs;
      bit previous;
      runs = 0;
      previous = 0;
      foreach (trace[index]) begin
        if (trace[index].value[STATUS_FLUSH] && !previous) runs++;
        previous = trace[index].value[STATUS_FLUSH];
      end
      return runs;
    endfunction

    // First read at or after the edge that shows the flush, -1 without one
    function int first_set(longint from_ps);
      foreach (trace[index]) begin
        if (trace[index].edge_ps >= from_ps && trace[index].value[STATUS_FLUSH]) return index;
      end
      return -1;
    endfunction

    // Last read of the run that contains read start
    function int run_end(int start);
      int index;
      index = start;
      while (index + 1 < trace.size() && trace[index+1].value[STATUS_FLUSH]) index++;
      return index;
    endfunction

    // A read in [from_ps, to_ps] that shows no flush
    function bit clear_between(longint from_ps, longint to_ps);
      foreach (trace[index]) begin
        if (trace[index].edge_ps >= from_ps && trace[index].edge_ps <= to_ps &&
            !trace[index].value[STATUS_FLUSH]) begin
          return 1;
        end
      end
      return 0;
    endfunction

    // Every STATUS read idle apart from the flush bit, no flush before the earliest request,
    // and none after the flush bound. Basis and mode are left out, since they describe an open
    // experiment and none is open here.
    function void check_trace(longint quiet_until, longint bound_from, string what);
      foreach (trace[index]) begin
        bit [31:0] value;
        value = trace[index].value;
        rdo_log::check((value & STATUS_IDLE_MASK) == 0, $sformatf(
                       "%s: STATUS %h shows more than a flush", what, value));
        if (trace[index].edge_ps < quiet_until) begin
          rdo_log::check(!value[STATUS_FLUSH], $sformatf(
                         "%s: STATUS %h shows a flush before fe_rst_n was low", what, value));
        end
        if (trace[index].edge_ps > bound_from + env.flush_bound_ps()) begin
          rdo_log::check(!value[STATUS_FLUSH], $sformatf(
                         "%s: STATUS %h shows a flush %0d ps after the later reset ended",
                         what,
                         value,
                         trace[index].edge_ps - bound_from
                         ));
        end
      end
      rdo_log::check(
          trace.size() > 0 && trace[trace.size()-1].edge_ps > bound_from + env.flush_bound_ps(),
          $sformatf("%s: STATUS not read past the flush bound", what));
    endfunction

    // TREADY low at the fe_clk edges in (from_ps, to_ps]
    function void check_ready_low(longint from_ps, longint to_ps, string what);
      foreach (ready[index]) begin
        if (ready[index].time_ps > from_ps && ready[index].time_ps <= to_ps &&
            ready[index].ready) begin
          rdo_log::fail($sformatf(
                        "%s: result_axis_tready high %0d ps after edge F", what,
                        ready[index].time_ps - from_ps));
        end
      end
    endfunction

    // TREADY back within the bound after the later reset's edge + 1 and high to the end. A
    // second flush that follows a joined one may take it low once more.
    function void check_ready_back(longint later_ps, int falls_allowed, string what);
      bit rose;
      bit high;
      int falls;
      longint last_rise;
      rose = 0;
      high = 0;
      falls = 0;
      last_rise = 0;
      foreach (ready[index]) begin
        if (ready[index].time_ps <= later_ps) continue;
        if (ready[index].ready && !high) begin
          rose = 1;
          last_rise = ready[index].time_ps;
        end
        if (!ready[index].ready && high) falls++;
        high = ready[index].ready;
      end
      rdo_log::check(rose && high, $sformatf("%s: result_axis_tready low at the end", what));
      rdo_log::check(falls <= falls_allowed, $sformatf(
                     "%s: result_axis_tready fell %0d times after the later reset ended, %0d second flushes",
                     what,
                     falls,
                     falls_allowed
                     ));
      rdo_log::check(last_rise - later_ps <= env.ready_bound_ps(), $sformatf(
                     "%s: result_axis_tready back %0d ps after the later reset ended",
                     what,
                     last_rise - later_ps
                     ));
      if (last_rise - later_ps > env.worst_ready_back_ps) begin
        env.worst_ready_back_ps = last_rise - later_ps;
      end
    endfunction

    // FRAMING_ERRS with the framing flag as the only error flag, then both cleared for the next
    // trial. Bit 8 follows the logical results of the traffic between trials.
    task take_errors(output int errors, input string what);
      bit [31:0] flags;
      bit [31:0] count;
      env.apb.read(REG_FLAGS, flags);
      env.apb.read(REG_FRAMING_ERRS, count);
      rdo_log::check(flags[3:0] == (count != 0 ? 4'(1 << FLAG_FRAMING) : 4'h0), $sformatf(
                     "%s: FLAGS %h with FRAMING_ERRS %0d", what, flags, count));
      errors = int'(count);
      env.apb.write(REG_FLAGS, 32'(1 << FLAG_FRAMING));
      env.apb.write(REG_FRAMING_ERRS, 32'h0);
    endtask

    // Stray beats are dropped without an error after a flush, then readouts resume
    task traffic_after(int max_rounds);
      resync();
      if (chance(50)) env.source.push_stray(urange(1, 3));
      push_experiment(urange(1, max_rounds));
      resync();
    endtask

    // One pulse with the core running and the source idle. The flush must show on STATUS as
    // one run and count exactly one framing error.
    task lone_pulse(int cycles);
      int errors;
      int start;
      int stop;
      longint later;
      string what;
      what = $sformatf("lone fe_rst_n pulse %0d of %0d edges", lone_flushes, cycles);
      ready.delete();
      start_poll(0);
      repeat (urange(2, 6)) @(posedge env.vif.clk);
      pulse(cycles);
      later = edge_g + fe_ps();
      wait_until(later + env.ready_bound_ps() + 12 * clk_ps());
      stop_poll();

      check_trace(edge_f, later, what);
      check_ready_low(edge_f, later, what);
      check_ready_back(later, 0, what);
      rdo_log::check(flush_runs() == 1, $sformatf(
                     "%s: %0d runs of STATUS bit 20, one flush expected", what, flush_runs()));
      start = first_set(edge_f);
      if (start >= 0) begin
        stop = run_end(start);
        if (trace[start].edge_ps - edge_f > arrival_max) arrival_max = trace[start].edge_ps - edge_f;
        if (trace[start].edge_ps - edge_f < arrival_min) arrival_min = trace[start].edge_ps - edge_f;
        if (trace[stop].edge_ps + clk_ps() - edge_f < end_min) begin
          end_min = trace[stop].edge_ps + clk_ps() - edge_f;
        end
        if (trace[stop].edge_ps + clk_ps() - edge_f > end_max) begin
          end_max = trace[stop].edge_ps + clk_ps() - edge_f;
        end
        $display("%s: STATUS shows the flush from %0d ps after edge F to %0d ps after edge G",
                 what, trace[start].edge_ps - edge_f, trace[stop].edge_ps - edge_g);

        // The fe side clears its pointer only after edge G, so the flush is still on there
        rdo_log::check(trace[stop].edge_ps + 2 * clk_ps() > edge_g, $sformatf(
                       "%s: STATUS shows the flush over %0d ps before edge G",
                       what,
                       edge_g - trace[stop].edge_ps - 2 * clk_ps()
                       ));
      end
      take_errors(errors, what);
      rdo_log::check(errors == 1, $sformatf("%s: %0d framing errors, one expected", what, errors));
      lone_flushes++;
    endtask

    function void print_lone();
      if (lone_flushes == 0) return;
      $display("lone flushes: %0d, STATUS set from %0d to %0d ps after edge F, clear from %0d to %0d ps",
               lone_flushes, arrival_min, arrival_max, end_min, end_max);
    endfunction
  endclass

  // fe_rst_n pulses of +min_edges to +max_edges edges while the core runs and the source is
  // idle, each followed by stray beats and an experiment
  class test_flush_fe_pulse extends rdo_flush_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      int pulses;
      int shortest;
      int longest;
      pulses = arg("pulses", 12);
      shortest = arg("min_edges", 1);
      longest = arg("max_edges", 3);
      begin_test();
      env.apb.expect_read(REG_FLAGS, 32'h0, "FLAGS after power-up");
      fork
        sample_ready();
      join_none
      for (int count = 0; count < pulses; count++) begin
        repeat (urange(0, 7)) @(posedge env.vif.fe_clk);
        lone_pulse(urange(shortest, longest));
        traffic_after(3);
      end
      push_experiment(urange(2, 5));
      env.wait_quiet();
      rdo_log::check(env.resets_fe == pulses, "fe resets missing");
      print_lone();
      env.finish($sformatf("%0d lone fe_rst_n pulses of %0d to %0d edges", pulses, shortest,
                           longest));
    endtask
  endclass

  // A core reset of +core_cycles edges, then an fe_rst_n pulse of +fe_cycles edges whose fall
  // sweeps from +from to +to fe_clk edges after rst_n rises, +repeats times each. An offset
  // lands inside the core's flush when the request reaches the core before that flush can end,
  // and after it when STATUS showed the flush over before edge F. The reach and the end come
  // from the trials that land after. Offsets in between may count either outcome.
  class test_flush_core_then_fe extends rdo_flush_test;
    trial_t trials[$];

    function new(rdo_env env);
      super.new(env);
    endfunction

    task trial(int offset, int core_cycles, int fe_cycles);
      trial_t record;
      longint edge_r;
      longint edge_h;
      longint rise_ps;
      longint later;
      int start;
      string what;
      what = $sformatf("fe_rst_n %0d fe_clk edges after a core reset", offset);

      // Core reset, with the pulse placed against the planned release
      ready.delete();
      env.source.drop_queue();
      @(posedge env.vif.clk);
      #1;
      env.vif.rst_n = 0;
      edge_r = longint'($time) - 1 + clk_ps();
      rise_ps = longint'($time) + core_cycles * clk_ps();
      pulse_done = 0;
      fork
        pulse_at(rise_ps + offset * fe_ps(), fe_cycles);
      join_none
      repeat (core_cycles) @(posedge env.vif.clk);
      #1;
      env.vif.rst_n = 1;
      edge_h = longint'($time) - 1 + clk_ps();
      env.resets_core++;
      env.rounds_pushed = 0;
      start_poll(edge_h + clk_ps());
      while (!pulse_done) @(posedge env.vif.fe_clk);
      later = edge_g + fe_ps() > edge_h + clk_ps() ? edge_g + fe_ps() : edge_h + clk_ps();
      wait_until(later + env.ready_bound_ps() + 12 * clk_ps());
      stop_poll();

      // Checks that hold at every offset
      check_trace(0, later, what);
      check_ready_low(edge_f, edge_g + fe_ps(), what);
      check_ready_low(edge_r + clk_ps() + 6 * fe_ps(), edge_h + clk_ps(), what);
      take_errors(record.errors, what);
      check_ready_back(later, record.errors, what);
      record.offset = offset;
      record.from_ps = edge_h;
      record.pulse_ps = edge_f;
      record.runs = flush_runs();
      record.gap_before = clear_between(edge_h + clk_ps(), edge_f);
      start = first_set(edge_f);
      record.arrival_ps = start >= 0 && record.gap_before ? trace[start].edge_ps - edge_f : -1;

      // Earliest end of the core's own flush, from edge H; H + 1 when STATUS never showed it
      record.end_ps = clk_ps();
      if (record.gap_before && trace.size() > 0 && trace[0].value[STATUS_FLUSH]) begin
        record.end_ps = trace[run_end(0)].edge_ps + clk_ps() - edge_h;
      end
      rdo_log::check(record.errors <= 1, $sformatf(
                     "%s: %0d framing errors for one pulse", what, record.errors));
      rdo_log::check(record.runs <= 2, $sformatf(
                     "%s: %0d runs of STATUS bit 20 for two resets", what, record.runs));
      if (record.runs == 2) begin
        rdo_log::check(record.errors == 1, $sformatf(
                       "%s: STATUS showed a second flush after the first ended, %0d framing errors",
                       what,
                       record.errors
                       ));
      end
      trials.push_back(record);
      configure_after_reset();
      traffic_after(3);
    endtask

    virtual task run();
      int core_cycles;
      int fe_cycles;
      int from;
      int to;
      int repeats;
      int lowest;
      longint reach;
      longint earliest_end;
      int counts[3][2];
      int afters;
      core_cycles = arg("core_cycles", 6);
      fe_cycles = arg("fe_cycles", 1);
      repeats = arg("repeats", 2);
      // Up to the flush bound of the Reset table and a few edges past it, so that some pulses come
      // after the core's flush whatever its length
      to = arg("to", int'((env.ready_bound_ps() - 1) / fe_ps()) + 4);

      // The pulse starts no earlier than two clk edges into the core reset
      lowest = core_cycles > 2 ? -int'((longint'(core_cycles) - 2) * clk_ps() / fe_ps()) : 0;
      from = arg("from", lowest);
      if (from < lowest) from = lowest;
      begin_test();
      fork
        sample_ready();
      join_none

      for (int offset = from; offset <= to; offset++) begin
        for (int count = 0; count < repeats; count++) begin
          repeat (urange(0, 3)) @(posedge env.vif.clk);
          trial(offset, core_cycles, fe_cycles);
        end
      end

      // Reach and end from the trials that land after
      reach = 0;
      earliest_end = 64'h7FFF_FFFF_FFFF;
      afters = 0;
      foreach (trials[index]) begin
        if (!trials[index].gap_before) continue;
        afters++;
        rdo_log::check(trials[index].arrival_ps >= 0, $sformatf(
                       "offset %0d: the core's flush was over before edge F, and STATUS showed no second flush",
                       trials[index].offset
                       ));
        if (trials[index].arrival_ps > reach) reach = trials[index].arrival_ps;
        if (trials[index].end_ps < earliest_end) earliest_end = trials[index].end_ps;
      end
      rdo_log::check(afters > 0, "no pulse came after the core's flush; widen +to");
      $display("request seen on STATUS at most %0d ps after edge F, core's flush over at least %0d ps after edge H",
               reach, earliest_end);

      // Outcomes by landing
      foreach (counts[landing]) counts[landing] = '{0, 0};
      foreach (trials[index]) begin
        landing_e landing;
        trial_t   record;
        record = trials[index];
        if (record.gap_before) landing = LANDS_AFTER;
        else if (record.pulse_ps + reach + slack_ps() < record.from_ps + earliest_end) begin
          landing = LANDS_INSIDE;
        end else landing = LANDS_NEAR;
        $display("offset %0d: edge F %0d ps from edge H, %s, %0d framing errors, %0d STATUS runs",
                 record.offset, record.pulse_ps - record.from_ps, landing.name(), record.errors,
                 record.runs);
        if (record.errors <= 1) counts[landing][record.errors]++;
        if (landing == LANDS_INSIDE) begin
          rdo_log::check(record.errors == 0, $sformatf(
                         "offset %0d: the request reached the core in its flush, %0d framing errors",
                         record.offset,
                         record.errors
                         ));
        end
        if (landing == LANDS_AFTER) begin
          rdo_log::check(record.errors == 1, $sformatf(
                         "offset %0d: the request reached the running core, %0d framing errors",
                         record.offset,
                         record.errors
                         ));
        end
      end
      $display("inside: %0d with no error, %0d with one; near the end: %0d with no error, %0d with one; after: %0d with no error, %0d with one",
               counts[LANDS_INSIDE][0], counts[LANDS_INSIDE][1], counts[LANDS_NEAR][0],
               counts[LANDS_NEAR][1], counts[LANDS_AFTER][0], counts[LANDS_AFTER][1]);
      rdo_log::check(counts[LANDS_INSIDE][0] + counts[LANDS_INSIDE][1] > 0,
                     "no pulse landed inside the core's flush; lower +from");

      push_experiment(urange(2, 5));
      push_experiment(urange(2, 5));
      env.wait_quiet();
      env.finish($sformatf(
                 "%0d trials, core resets of %0d edges, fe_rst_n pulses of %0d edges at offsets %0d to %0d",
                 trials.size(),
                 core_cycles,
                 fe_cycles,
                 from,
                 to
                 ));
    endtask
  endclass

  // Lone fe_rst_n pulses, then pairs whose second pulse falls +from to +to fe_clk edges after
  // the first rises. The second request takes as long to show on STATUS as the first, give or
  // take the clk edge that samples it, and the lone pulses give the earliest end of a flush.
  // The pair counts one framing error when the second request arrives before that end, and
  // two when STATUS shows the first flush over before a second one. In between it may count
  // either, because STATUS is read every other cycle and misses a break of one cycle.
  class test_flush_fe_twice extends rdo_flush_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      int first_cycles;
      int second_cycles;
      int from;
      int to;
      int repeats;
      int counts[3][3];
      int pairs;
      first_cycles = arg("first_cycles", 1);
      second_cycles = arg("second_cycles", 1);
      from = arg("from", 0);
      to = arg("to", 16);
      repeats = arg("repeats", 2);
      pairs = 0;
      begin_test();
      fork
        sample_ready();
      join_none

      // Lone flushes
      for (int count = 0; count < arg("lone", 8); count++) begin
        repeat (urange(0, 7)) @(posedge env.vif.fe_clk);
        lone_pulse(first_cycles);
        traffic_after(2);
      end
      print_lone();
      foreach (counts[landing]) counts[landing] = '{0, 0, 0};

      // Pairs
      for (int gap = from; gap <= to; gap++) begin
        for (int count = 0; count < repeats; count++) begin
          longint first_f;
          longint first_g;
          longint later;
          int errors;
          bit gap_between;
          int start;
          longint latest;
          landing_e landing;
          string what;
          what = $sformatf("second fe_rst_n %0d edges after the first", gap);
          repeat (urange(0, 7)) @(posedge env.vif.fe_clk);
          ready.delete();
          start_poll(0);
          repeat (urange(2, 6)) @(posedge env.vif.clk);
          pulse(first_cycles);
          first_f = edge_f;
          first_g = edge_g;
          repeat (gap) @(posedge env.vif.fe_clk);
          pulse(second_cycles);
          later = edge_g + fe_ps();
          wait_until(later + env.ready_bound_ps() + 12 * clk_ps());
          stop_poll();

          check_trace(first_f, later, what);
          take_errors(errors, what);
          check_ready_low(first_f, first_g + fe_ps(), what);
          check_ready_low(edge_f, later, what);
          check_ready_back(later, errors > 1 ? errors - 1 : 0, what);

          // Landing of the second request against the first flush on STATUS
          start = first_set(first_f);
          latest = start >= 0 ? edge_f + trace[start].edge_ps - first_f + clk_ps() : 0;
          gap_between = start >= 0 && trace[start].edge_ps < edge_f &&
              clear_between(trace[run_end(start)].edge_ps, edge_f);
          if (gap_between || flush_runs() == 2) landing = LANDS_AFTER;
          else if (start >= 0 && latest < first_f + end_min - clk_ps()) landing = LANDS_INSIDE;
          else landing = LANDS_NEAR;
          $display("gap %0d: second edge F %0d ps after the first, first flush seen to %0d ps after it, %s, %0d framing errors, %0d STATUS runs",
                   gap, edge_f - first_f,
                   start >= 0 ? trace[run_end(start)].edge_ps - edge_f : longint'(-1),
                   landing.name(), errors, flush_runs());
          rdo_log::check(errors == 1 || errors == 2, $sformatf(
                         "%s: %0d framing errors for two pulses", what, errors));
          rdo_log::check(flush_runs() == 1 || flush_runs() == 2, $sformatf(
                         "%s: %0d runs of STATUS bit 20 for two pulses", what, flush_runs()));
          if (landing == LANDS_AFTER) begin
            rdo_log::check(errors == 2, $sformatf(
                           "%s: STATUS showed the first flush over before the second, %0d framing errors",
                           what,
                           errors
                           ));
            rdo_log::check(flush_runs() == 2, $sformatf(
                           "%s: STATUS showed the first flush over but no second flush", what));
          end
          if (landing == LANDS_INSIDE) begin
            rdo_log::check(errors == 1, $sformatf(
                           "%s: the second request reached the core in the first flush, %0d framing errors",
                           what,
                           errors
                           ));
          end
          if (errors >= 1 && errors <= 2) counts[landing][errors]++;
          pairs++;
          traffic_after(3);
        end
      end
      $display("inside: %0d with one error, %0d with two; near the end: %0d with one, %0d with two; after: %0d with one, %0d with two",
               counts[LANDS_INSIDE][1], counts[LANDS_INSIDE][2], counts[LANDS_NEAR][1],
               counts[LANDS_NEAR][2], counts[LANDS_AFTER][1], counts[LANDS_AFTER][2]);
      // The second request can arrive no sooner than a cycle after the first pulse ends, and
      // a lone flush ends about a crossing after fe_rst_n rises, so few pairs land surely inside
      if (counts[LANDS_INSIDE][1] + counts[LANDS_INSIDE][2] == 0) begin
        $display("no second request surely landed inside the first flush");
      end
      rdo_log::check(counts[LANDS_AFTER][1] + counts[LANDS_AFTER][2] > 0,
                     "no second pulse came after the first flush; raise +to");

      push_experiment(urange(2, 5));
      push_experiment(urange(2, 5));
      env.wait_quiet();
      env.finish($sformatf(
                 "%0d pulse pairs of %0d and %0d edges, %0d to %0d edges apart",
                 pairs,
                 first_cycles,
                 second_cycles,
                 from,
                 to
                 ));
    endtask
  endclass

  function automatic rdo_test flush_test(string name, rdo_env env);
    case (name)
      "flush_fe_pulse": begin
        test_flush_fe_pulse test;
        test = new(env);
        return test;
      end
      "flush_core_then_fe": begin
        test_flush_core_then_fe test;
        test = new(env);
        return test;
      end
      "flush_fe_twice": begin
        test_flush_fe_twice test;
        test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
