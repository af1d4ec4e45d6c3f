// Core resets that meet register transfers, out-of-range table accesses and shot log writes
package rdo_tests_reset_transfers_pkg;
  import ufd_rdo_pkg::*;
  import rdo_tb_pkg::*;
  import rdo_tb_source_pkg::*;
  import rdo_tb_env_pkg::*;
  import rdo_tests_reset_pkg::*;
  import rdo_tests_memory_reset_pkg::*;

  // Edges from the setup phase to edge R
  localparam int OFFSETS = 4;

  // The specification bounds the wait after a reset only for memory accesses, so every held
  // transfer gets the largest of those bounds
  localparam int HELD_WAIT_LIMIT = 18;

  localparam int SHOT_ENTRIES = 256;

  localparam logic [7:0] HELD_COUNTERS[4] = '{
      REG_READOUTS,
      REG_RESULTS_0,
      REG_RESULTS_1,
      REG_CODEWORDS_SENT
  };

  class rdo_reset_transfer_test extends rdo_memory_reset_test;
    int     held_count;
    int     held_at    [OFFSETS];
    int     cases_at   [OFFSETS];
    longint reset_ps;

    function new(rdo_env env);
      super.new(env);
      held_count = 0;
      foreach (held_at[offset]) held_at[offset] = 0;
      foreach (cases_at[offset]) cases_at[offset] = 0;
      reset_ps = 0;
    endfunction

    virtual function void note_reset();
      held.reset = env.vif.clk_cycle;
      reset_ps   = longint'($time);
    endfunction

    virtual function void mirror_held(bit [7:0] address, bit [31:0] data, bit [3:0] strobe,
                                      bit [31:0] mirror_address);
      mirror(address, data, strobe, mirror_address);
    endfunction

    // One transfer with rst_n sampled low first at edge setup + offset, for any offset from 0.
    // The setup phase is driven one cycle late so that the reset can start ahead of it.
    task placed_access(bit is_write, bit [7:0] address, bit [31:0] data, bit [3:0] strobe,
                       bit [31:0] mirror_address, int offset, int cycles, bit drop = 1);
      longint give_up;
      while (env.apb.locked) @(posedge env.vif.clk);
      env.apb.locked = 1;
      if (env.apb.aligned_time != longint'($time)) begin
        @(posedge env.vif.clk);
        #1;
      end
      held.setup = -1;
      held.reset = -1;
      held.reset_end = -1;
      held.done = -1;
      held.data = 0;
      held.error = 0;
      give_up = 0;
      fork
        begin
          repeat (offset) @(posedge env.vif.clk);
          if (drop) env.source.drop_queue();
          env.core_reset(cycles);
        end
        begin
          @(posedge env.vif.clk);
          #1;
          env.vif.psel = 1;
          env.vif.penable = 0;
          env.vif.pwrite = is_write;
          env.vif.paddr = address;
          env.vif.pwdata = is_write ? data : $urandom;
          env.vif.pstrb = is_write ? strobe : 4'd0;
          env.vif.pprot = 3'($urandom);
          @(posedge env.vif.clk);
          held.setup = env.vif.clk_cycle;
          give_up = held.setup + longint'(offset) + longint'(cycles) + 40;
          if (!env.vif.rst_n) begin
            held.reset = held.setup;
            reset_ps   = longint'($time);
          end
          #1;
          env.vif.penable = 1;
          watch_transfer(is_write, address, data, strobe, mirror_address, give_up);
        end
      join
      if (held.reset != held.setup + longint'(offset)) begin
        rdo_log::fail($sformatf(
                      "rst_n sampled low first %0d edges after the setup, %0d intended",
                      held.reset - held.setup,
                      offset
                      ));
      end
      cases_at[offset]++;
      if (was_waiting()) begin
        held_count++;
        held_at[offset]++;
      end
    endtask

    // A table write goes to the model only for an entry that exists
    function void mirror(bit [7:0] address, bit [31:0] data, bit [3:0] strobe,
                         bit [31:0] mirror_address);
      int kind;
      int qubit;
      if ({address[7:2], 2'b00} != REG_CAL_DATA) begin
        env.scoreboard.on_write(address, data, strobe);
        return;
      end
      kind  = int'(mirror_address[9]);
      qubit = int'(mirror_address[8:2]);
      if (qubit < qubits_of(kind)) mirror_write(mirror_address, data, strobe);
    endfunction

    // A transfer set up at edge R cannot finish before the reset, and a register transfer
    // that finished before edge R had no wait state
    function bit placement_ok(int offset, string what);
      if (offset == 0 && !was_waiting()) begin
        $display("[%0t] %s: set up at edge R but not held (%s)", $time, what, edges());
        return 0;
      end
      if (!was_waiting() && held.done != held.setup + 1) begin
        $display("[%0t] %s: %0d wait states before the reset (%s)", $time, what,
                 held.done - held.setup - 1, edges());
        return 0;
      end
      return 1;
    endfunction

    function void report_offsets(string what);
      string line;
      line = "";
      foreach (held_at[offset]) begin
        line = {
          line, $sformatf(", offset %0d %0d of %0d", offset, held_at[offset], cases_at[offset])
        };
      end
      $display("%s held by the reset%s", what, line);
      if (held_count == 0) rdo_log::fail($sformatf("no %s was held by the reset", what));
    endfunction
  endclass

  // CAL_DATA writes and reads at entries outside the table, met by a core reset
  class test_reset_cal_out_of_range extends rdo_reset_transfer_test;
    int writes;
    int reads;
    int words_checked;

    function new(rdo_env env);
      super.new(env);
      writes = 0;
      reads = 0;
      words_checked = 0;
    endfunction

    // A wrong word is reported and put back, so that later cases start from the copy
    task expect_word(int kind, int qubit, int word, string what, inout bit ok);
      bit [31:0] value;
      env.apb.write(REG_CAL_ADDR, cal_address(kind, qubit, word));
      env.apb.read(REG_CAL_DATA, value);
      words_checked++;
      if (value != table_copy[kind][qubit][word]) begin
        $display("[%0t] %s: kind %0d qubit %0d word %0d reads %h, expected %h", $time, what, kind,
                 qubit, word, value, table_copy[kind][qubit][word]);
        env.apb.write(REG_CAL_DATA, table_copy[kind][qubit][word]);
        ok = 0;
      end
    endtask

    // Every strobed lane gets a low nibble, writable in every word, unlike both watched words
    function bit [31:0] draw_data(bit [31:0] first_word, bit [31:0] second_word, bit [3:0] strobe);
      bit [31:0] data;
      data = $urandom;
      for (int lane = 0; lane < 4; lane++) begin
        if (strobe[lane]) begin
          do begin
            data[8*lane+:4] = 4'($urandom);
          end while (data[8*lane+:4] == first_word[8*lane+:4] ||
                     data[8*lane+:4] == second_word[8*lane+:4]);
        end
      end
      return data;
    endfunction

    task one_case(int index);
      int kind;
      int qubit;
      int alias_qubit;
      int word;
      int offset;
      int cycles;
      bit is_write;
      bit [31:0] address;
      bit [31:0] data;
      bit [3:0] strobe;
      bit ok;
      string what;

      kind = urange(0, 1);
      qubit = urange(qubits_of(kind), 127);
      alias_qubit = qubit % qubits_of(kind);
      word = urange(0, 3);
      is_write = index % 2 == 0;
      offset = (index / 2) % OFFSETS;
      cycles = reset_cycles();
      address = cal_address(kind, qubit, word);
      strobe = chance(50) ? 4'hF : 4'(urange(1, 14));
      data = draw_data(table_copy[0][0][0], table_copy[kind][alias_qubit][word], strobe);
      what = $sformatf(
          "%s %0d (kind %0d qubit %0d word %0d, offset %0d)",
          is_write ? "write" : "read",
          index,
          kind,
          qubit,
          word,
          offset
      );
      if (is_write) writes++;
      else reads++;

      env.apb.write(REG_CAL_ADDR, address);
      placed_access(is_write, REG_CAL_DATA, data, strobe, address, offset, cycles);
      cases++;
      if (was_waiting()) waited++;
      ok = placement_ok(offset, what);
      ok &= timing_ok(HELD_WAIT_LIMIT, what);
      if (!held.error || held.data != 0) begin
        $display("[%0t] %s: PSLVERR %0d PRDATA %h, expected PSLVERR with 0 (%s)", $time, what,
                 held.error, held.data, edges());
        ok = 0;
      end
      if (arg("show_cases", 0) != 0) $display("[%0t] %s: %s", $time, what, edges());

      resync();
      configure_after_reset();
      expect_cleared(REG_CAL_ADDR, what, ok);
      expect_word(0, 0, 0, what, ok);
      expect_word(kind, alias_qubit, word, what, ok);
      if (!ok) begin
        string stimulus;
        stimulus = is_write ? $sformatf("data %h strobes %h, ", data, strobe) : "";
        $display("[%0t] %s went wrong: %s%s", $time, what, stimulus, edges());
        wrong++;
      end
    endtask

    task check_table();
      int words_wrong;
      words_wrong = 0;
      for (int kind = 0; kind < 2; kind++) begin
        for (int qubit = 0; qubit < qubits_of(kind); qubit++) begin
          for (int word = 0; word < 4; word++) begin
            bit [31:0] value;
            env.apb.write(REG_CAL_ADDR, cal_address(kind, qubit, word));
            env.apb.read(REG_CAL_DATA, value);
            words_checked++;
            if (value != table_copy[kind][qubit][word]) begin
              $display("kind %0d qubit %0d word %0d reads %h, expected %h", kind, qubit, word,
                       value, table_copy[kind][qubit][word]);
              words_wrong++;
            end
          end
        end
      end
      rdo_log::check(words_wrong == 0, $sformatf("%0d table words wrong at the end", words_wrong));
    endtask

    virtual task run();
      int count;
      count = arg("accesses", 32);
      prepare();
      for (int index = 0; index < count; index++) one_case(index);
      check_table();
      report_offsets("out-of-range CAL_DATA access");
      report_counts("out-of-range CAL_DATA accesses");
      env.finish($sformatf(
                 "%0d out-of-range CAL_DATA writes and %0d reads met by core resets, %0d held, %0d table words checked",
                 writes,
                 reads,
                 held_count,
                 words_checked
                 ));
    endtask
  endclass

  typedef enum int {
    READ_CAL_ADDR,
    READ_SHOT_ADDR,
    READ_CTRL,
    READ_COUNTER,
    WRITE_CTRL,
    WRITE_CAL_ADDR,
    REGISTER_CASES
  } register_case_e;

  // Register reads and writes met by a core reset
  class test_reset_register_read extends rdo_reset_transfer_test;
    int held_reads;
    int held_writes;

    function new(rdo_env env);
      super.new(env);
      held_reads  = 0;
      held_writes = 0;
    endfunction

    function bit [31:0] reset_value(bit [7:0] address);
      return address == REG_CTRL ? CTRL_RESET : 32'd0;
    endfunction

    function bit [31:0] field_mask(bit [7:0] address);
      case (address)
        REG_CTRL: return CTRL_MASK;
        REG_CAL_ADDR: return 32'h3FF;
        REG_SHOT_ADDR: return 32'hFF;
        default: return 32'hFFFF_FFFF;
      endcase
    endfunction

    // A value other than the reset value, for a counter from one experiment
    task set_before(bit [7:0] address, output bit [31:0] value);
      bit [31:0] cleared;
      bit [31:0] seen;
      cleared = reset_value(address);
      if (address >= REG_READOUTS) begin
        env.push(int'(KIND_DATA), 1);
        resync();
        value = env.model_counter(address);
        rdo_log::check(value != 0, $sformatf("counter %h still 0 after an experiment", address));
      end else begin
        value = cleared;
        while (value == cleared) value = $urandom & field_mask(address);
        env.apb.write(address, value);
      end
      env.apb.read(address, seen);
      rdo_log::check(seen == value, $sformatf(
                     "register %h reads %h, expected %h", address, seen, value));
    endtask

    function bit [7:0] case_address(register_case_e which);
      case (which)
        READ_CAL_ADDR, WRITE_CAL_ADDR: return REG_CAL_ADDR;
        READ_SHOT_ADDR: return REG_SHOT_ADDR;
        READ_CTRL, WRITE_CTRL: return REG_CTRL;
        default: return HELD_COUNTERS[urange(0, 3)];
      endcase
    endfunction

    task one_case(int index);
      register_case_e which;
      bit [7:0] address;
      bit is_write;
      int offset;
      int cycles;
      bit [31:0] previous;
      bit [31:0] data;
      bit [3:0] strobe;
      bit [31:0] expected;
      bit [31:0] value;
      bit ok;
      string what;

      which = register_case_e'(index % int'(REGISTER_CASES));
      offset = (index / int'(REGISTER_CASES)) % OFFSETS;
      cycles = reset_cycles();
      address = case_address(which);
      is_write = which == WRITE_CTRL || which == WRITE_CAL_ADDR;
      what = $sformatf("%s %0d (register %h, offset %0d)", which.name(), index, address, offset);
      set_before(address, previous);

      // A write must change the reset value, and a CAL_ADDR write must also give another
      // value when merged into the old contents, so that a write landing before the reset shows
      strobe = 0;
      data   = 0;
      if (is_write) begin
        bit telling;
        telling = 0;
        for (int tries = 0; tries < 1000 && !telling; tries++) begin
          bit [31:0] after_reset;
          bit [31:0] after_old;
          data = $urandom;
          strobe = 4'(urange(1, 15));
          after_reset = env.scoreboard.merge(reset_value(address), data, strobe);
          after_old = env.scoreboard.merge(previous, data, strobe);
          after_reset &= field_mask(address);
          after_old &= field_mask(address);
          telling = after_reset != reset_value(address);
          if (address == REG_CAL_ADDR && after_reset == after_old) telling = 0;
        end
        rdo_log::check(telling, $sformatf("%s: no telling write found", what));
      end

      placed_access(is_write, address, data, strobe, 0, offset, cycles);
      cases++;
      if (was_waiting()) begin
        waited++;
        if (is_write) held_writes++;
        else held_reads++;
      end
      ok = placement_ok(offset, what);
      ok &= timing_ok(HELD_WAIT_LIMIT, what);
      if (held.error) begin
        $display("[%0t] %s: PSLVERR (%s)", $time, what, edges());
        ok = 0;
      end

      // Held reads return the register after the reset
      if (!is_write) begin
        expected = was_waiting() ? reset_value(address) : previous;
        if (held.data != expected) begin
          $display("[%0t] %s: read %h, expected %h (%s)", $time, what, held.data, expected,
                   edges());
          ok = 0;
        end
      end
      if (arg("show_cases", 0) != 0) $display("[%0t] %s: %s", $time, what, edges());

      // Held writes land on the register as the reset left it
      resync();
      if (is_write) begin
        expected = reset_value(address);
        if (was_waiting()) expected = env.scoreboard.merge(expected, data, strobe);
        expected &= field_mask(address);
        env.apb.read(address, value);
        if (value != expected) begin
          $display("[%0t] %s: reads back %h after the reset, expected %h (data %h strobes %h)",
                   $time, what, value, expected, data, strobe);
          ok = 0;
        end
      end
      configure_after_reset();
      if (!ok) begin
        $display("[%0t] %s went wrong: %s", $time, what, edges());
        wrong++;
      end
    endtask

    virtual task run();
      int count;
      count = arg("accesses", 48);
      begin_test();
      for (int index = 0; index < count; index++) one_case(index);
      $display("held by the reset: %0d reads, %0d writes", held_reads, held_writes);
      report_offsets("register transfer");
      report_counts("register transfers");
      rdo_log::check(held_reads > 0 && held_writes > 0, $sformatf(
                     "%0d reads and %0d writes held by the reset", held_reads, held_writes));
      env.finish($sformatf(
                 "%0d register transfers met by core resets, %0d reads and %0d writes held",
                 cases,
                 held_reads,
                 held_writes
                 ));
    endtask
  endclass

  // Core resets placed around the arrival of a logged qubit's result. Each reset has a twin
  // run without reset, started at the same phase of the two clocks, whose SHOT_STATUS reads
  // tell whether the log had taken the result by edge R.
  class test_reset_shot_in_flight extends rdo_reset_transfer_test;
    int            qubit;
    int            group;
    int            period;
    bit     [31:0] shot_iq         [SHOT_ENTRIES];
    bit     [31:0] shot_state      [SHOT_ENTRIES];
    longint        clk_edge_ps;
    longint        start_ps;
    longint        beat_ps;
    longint        reset_edge;
    int            in_flight;
    int            in_flight_late;
    int            logged_first;
    int            cut_kept;
    int            entries_checked;

    function new(rdo_env env);
      super.new(env);
      in_flight = 0;
      in_flight_late = 0;
      logged_first = 0;
      cut_kept = 0;
      entries_checked = 0;
      clk_edge_ps = 0;
    endfunction

    function readout_shape_t forced(int state);
      readout_shape_t shape;
      shape = rdo_source::whole();
      shape.force_state = state;
      return shape;
    endfunction

    function bit [31:0] shot_ctrl();
      return {23'd0, 1'b1, 1'(KIND_MEASURE), 7'(qubit)};
    endfunction

    // fe_clk cycles after which both clocks return to the same phase
    function int phase_period();
      int a;
      int b;
      a = env.vif.fe_ps;
      b = env.vif.clk_ps;
      while (b != 0) begin
        int rest;
        rest = a % b;
        a = b;
        b = rest;
      end
      return env.vif.clk_ps / a;
    endfunction

    // I, Q and state of the logged qubit in a readout, from the model's discriminator
    function void result_of(int index, output bit [31:0] iq, output bit [31:0] state);
      rdo_readout readout;
      int i;
      int q;
      readout = env.scoreboard.readouts[index];
      if (readout.kind != int'(KIND_MEASURE) || readout.results() <= qubit) begin
        rdo_log::fail($sformatf("readout %0d lacks qubit %0d", readout.id, qubit));
      end
      i = readout.i_value[qubit];
      q = readout.q_value[qubit];
      iq = {16'(q), 16'(i)};
      state = 32'(rdo_model_state(int'(KIND_MEASURE), qubit, i, q));
    endfunction

    task watch_clk();
      forever begin
        @(posedge env.vif.clk);
        clk_edge_ps = longint'($time);
      end
    endtask

    task read_entry(int entry, output bit [31:0] iq, output bit [31:0] state);
      env.apb.write(REG_SHOT_ADDR, entry);
      env.apb.read(REG_SHOT_IQ, iq);
      env.apb.read(REG_SHOT_STATE, state);
      entries_checked++;
    endtask

    task expect_entry(int entry, string what, inout bit ok);
      bit [31:0] iq;
      bit [31:0] state;
      read_entry(entry, iq, state);
      if (iq != shot_iq[entry] || state != shot_state[entry]) begin
        $display("[%0t] %s: shot entry %0d reads %h state %0d, expected %h state %0d", $time, what,
                 entry, iq, state, shot_iq[entry], shot_state[entry]);
        ok = 0;
      end
    endtask

    // A full log of known contents, so that every entry holds a value that later logs replace
    task fill_log();
      int first;
      bit ok;
      env.apb.write(REG_SHOT_CTRL, shot_ctrl());
      first = env.scoreboard.readouts.size();
      env.push_shaped(int'(KIND_MEASURE), 1, forced(0));
      for (int count = 1; count < SHOT_ENTRIES + 4; count++) begin
        env.push_shaped(int'(KIND_MEASURE), 0, forced(0));
      end
      env.push(int'(KIND_DATA), 0);
      resync();
      env.apb.expect_read(REG_SHOT_STATUS, SHOT_ENTRIES, "full log");
      ok = 1;
      for (int entry = 0; entry < SHOT_ENTRIES; entry++) begin
        result_of(first + entry, shot_iq[entry], shot_state[entry]);
        expect_entry(entry, "full log", ok);
      end
      rdo_log::check(ok, "the full log reads back wrong");
    endtask

    // Releases the queued readouts so that the start beat is taken at the first fe_clk edge
    // after one of the given phase, and places edge R the given clk edges after the logged
    // qubit's later beat
    task release_at(int phase, int lead);
      longint beat_edge;
      env.source.paused = 1;
      @(posedge env.vif.fe_clk);
      while (env.vif.fe_cycle % longint'(period) != longint'(phase)) @(posedge env.vif.fe_clk);
      env.source.paused = 0;
      start_ps = longint'($time);
      beat_ps = start_ps + longint'(2 * group + 2) * longint'(env.vif.fe_ps);
      beat_edge = env.vif.clk_cycle + (beat_ps - clk_edge_ps) / longint'(env.vif.clk_ps);
      reset_edge = beat_edge + longint'(lead);
      if (reset_edge - 4 <= env.vif.clk_cycle) rdo_log::fail("the reset is placed too early");
    endtask

    function longint beat_taken(int index);
      return env.scoreboard.readouts[index].group_time[group];
    endfunction

    // Twin without reset: SHOT_STATUS as it is after edges R - 2, R and R + 2
    task twin(int phase, int lead, output bit [31:0] counts[3], output int first);
      first = env.scoreboard.readouts.size();
      env.source.paused = 1;
      env.push_shaped(int'(KIND_MEASURE), 1, forced(1));
      env.push(int'(KIND_DATA), 0);
      release_at(phase, lead);
      while (env.vif.clk_cycle < reset_edge - 3) @(posedge env.vif.clk);
      for (int index = 0; index < 3; index++) begin
        env.apb.read(REG_SHOT_STATUS, counts[index]);
        rdo_log::check(
            env.vif.clk_cycle == reset_edge + 2 * index, $sformatf(
            "twin read %0d ended at edge %0d, R is %0d", index, env.vif.clk_cycle, reset_edge));
      end
      resync();
      rdo_log::check(
          beat_taken(first) == beat_ps, $sformatf(
          "twin: the logged qubit's beat taken at %0t, expected %0t", beat_taken(first), beat_ps));
    endtask

    task one_case(int index);
      int fillers;
      int first;
      int twin_first;
      int boundary;
      int phase;
      int lead;
      bit [31:0] counts[3];
      bit [31:0] cut_iq;
      bit [31:0] cut_state;
      bit [31:0] iq;
      bit [31:0] state;
      bit logged;
      bit ok;
      string what;

      fillers = urange(0, 4);
      phase = urange(0, period - 1);
      lead = index % 16 - 2;
      what = $sformatf("reset %0d (R %0d clk edges after the beat, phase %0d)", index, lead, phase);
      ok = 1;

      // Log restarted, then filler readouts and the twin's readout logged
      env.apb.write(REG_SHOT_CTRL, shot_ctrl());
      first = env.scoreboard.readouts.size();
      if (fillers > 0) begin
        env.push_shaped(int'(KIND_MEASURE), 1, forced(1));
        for (int count = 1; count < fillers; count++) begin
          env.push_shaped(int'(KIND_MEASURE), 0, forced(1));
        end
        env.push(int'(KIND_DATA), 0);
        resync();
      end
      twin(phase, lead, counts, twin_first);
      for (int entry = 0; entry < fillers; entry++) begin
        result_of(first + entry, shot_iq[entry], shot_state[entry]);
      end
      result_of(twin_first, shot_iq[fillers], shot_state[fillers]);
      env.apb.expect_read(REG_SHOT_STATUS, fillers + 1, {what, ": entries before the cut"});
      boundary = fillers + 1;
      foreach (counts[slot]) begin
        if (counts[slot] < 32'(fillers) || counts[slot] > 32'(fillers + 1) ||
            slot > 0 && counts[slot] < counts[slot-1]) begin
          rdo_log::fail(
              $sformatf(
              "%s: twin counts %0d %0d %0d from %0d", what, counts[0], counts[1], counts[2], fillers
              ));
        end
      end

      // The same readout, cut by the reset
      first = env.scoreboard.readouts.size();
      env.source.paused = 1;
      env.push_shaped(int'(KIND_MEASURE), 1, forced(1));
      release_at(phase, lead);

      // The source keeps sending up to edge R, as in the twin
      while (env.vif.clk_cycle < reset_edge - 4) @(posedge env.vif.clk);
      fork
        begin
          while (env.vif.clk_cycle < reset_edge) @(posedge env.vif.clk);
          env.source.drop_queue();
        end
      join_none
      placed_access(0, REG_SHOT_STATUS, 0, 0, 0, 1, reset_cycles(), 0);
      if (was_waiting() || held.reset != reset_edge) begin
        $display("[%0t] %s: SHOT_STATUS read not placed as intended (%s)", $time, what, edges());
        ok = 0;
      end
      if (reset_ps > beat_ps && beat_taken(first) != beat_ps) begin
        $display("[%0t] %s: beat taken at %0t, expected %0t", $time, what, beat_taken(first),
                 beat_ps);
        ok = 0;
      end
      if (held.data != counts[0] + 1) begin
        $display("[%0t] %s: SHOT_STATUS %0d after edge R - 2, the twin had %0d of %0d", $time,
                 what, held.data, counts[0], fillers);
        ok = 0;
      end
      resync();
      configure_after_reset();

      // The result is logged when the twin's count took it by edge R
      logged = counts[1] == 32'(fillers + 1);
      if (reset_ps > beat_ps && !logged) begin
        in_flight++;
        if (counts[2] == 32'(fillers + 1)) in_flight_late++;
      end
      // A reset ahead of the beat leaves no result to log
      cut_iq = ~shot_iq[boundary];
      cut_state = ~shot_state[boundary];
      if (env.scoreboard.readouts[first].results() > qubit) begin
        result_of(first, cut_iq, cut_state);
      end
      if (cut_iq == shot_iq[boundary] && cut_state == shot_state[boundary]) begin
        $display("[%0t] %s: the cut result equals entry %0d", $time, what, boundary);
        ok = 0;
      end
      read_entry(boundary, iq, state);
      if (logged) begin
        logged_first++;
        shot_iq[boundary] = cut_iq;
        shot_state[boundary] = cut_state;
      end else if (iq == cut_iq && state == cut_state) begin
        $display("[%0t] %s: entry %0d holds the cut result, which the log had not taken by edge R",
                 $time, what, boundary);
        shot_iq[boundary] = cut_iq;
        shot_state[boundary] = cut_state;
        ok = 0;
      end else begin
        cut_kept++;
      end
      for (int entry = 0; entry <= boundary + 2; entry++) expect_entry(entry, what, ok);
      if (arg("show_cases", 0) != 0) begin
        $display("[%0t] %s: twin counts %0d %0d %0d from %0d, R %0d ps after the beat", $time,
                 what, counts[0], counts[1], counts[2], fillers, reset_ps - beat_ps);
      end
      cases++;
      if (!ok) begin
        $display("[%0t] %s went wrong: twin counts %0d %0d %0d from %0d, %s", $time, what,
                 counts[0], counts[1], counts[2], fillers, edges());
        wrong++;
      end
    endtask

    virtual task run();
      int count;
      bit ok;
      count  = arg("resets", 48);
      qubit  = arg("qubit", urange(32, 100));
      group  = qubit / int'(LANES);
      period = phase_period();
      prepare();
      fork
        watch_clk();
      join_none
      env.apb.write(REG_NEXT_EXP, 32'h0);
      fill_log();
      for (int index = 0; index < count; index++) one_case(index);
      ok = 1;
      for (int entry = 0; entry < SHOT_ENTRIES; entry++) expect_entry(entry, "at the end", ok);
      rdo_log::check(ok, "shot log entries wrong at the end");
      $display(
          "shot log resets: %0d, %0d met a result in flight (%0d within two cycles of its log write), %0d after it was logged, %0d kept the entry's old value",
          cases, in_flight, in_flight_late, logged_first, cut_kept);
      if (wrong > 0) rdo_log::fail($sformatf("%0d of %0d resets went wrong", wrong, cases));
      rdo_log::check(in_flight_late > 0,
                     "no reset met a result within two cycles of its log write");
      rdo_log::check(logged_first > 0, "no reset came after the log write");
      env.finish($sformatf(
                 "%0d core resets around the results of measure qubit %0d, %0d shot log entries read",
                 cases,
                 qubit,
                 entries_checked
                 ));
    endtask
  endclass

  function automatic rdo_test reset_transfer_test(string name, rdo_env env);
    case (name)
      "reset_cal_out_of_range": begin
        test_reset_cal_out_of_range test;
        test = new(env);
        return test;
      end
      "reset_register_read": begin
        test_reset_register_read test;
        test = new(env);
        return test;
      end
      "reset_shot_in_flight": begin
        test_reset_shot_in_flight test;
        test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
