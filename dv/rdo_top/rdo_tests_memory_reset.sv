// Core resets that meet a calibration or shot log access still waiting for its memory
package rdo_tests_memory_reset_pkg;
  import ufd_rdo_pkg::*;
  import rdo_tb_pkg::*;
  import rdo_tb_source_pkg::*;
  import rdo_tb_env_pkg::*;
  import rdo_tests_reset_pkg::*;

  // Writable bits of calibration words 0 to 3
  localparam bit [31:0] WRITABLE[4] = '{32'h0FFF_0FFF, 32'h0FFF_FFFF, 32'h0FFF_0FFF, 32'hFFFF_FFFF};

  // Wait states allowed from the cycle after edge H + 1. The shot log is stopped by the reset,
  // so no log write can take the memories first.
  localparam int CAL_WAIT_LIMIT = 18;
  localparam int SHOT_WAIT_LIMIT = 1;

  // Wait states of a table access whose bank is free in its setup cycle
  localparam int CAL_FREE_WAITS = 2;

  // Read delays tried and readouts sent per shot log case. Each delay is tried on four readouts,
  // because the crossing moves a group by a cycle either way and two tries can both miss.
  localparam int DELAYS = 16;
  localparam int LEARN_TRIES = 4;
  localparam int SHOT_READOUTS = 9;

  // clk edges of one transfer held across a core reset
  typedef struct {
    longint    setup;
    longint    reset;
    longint    reset_end;
    longint    done;
    bit [31:0] data;
    bit        error;
  } held_t;

  class rdo_memory_reset_test extends rdo_reset_test;
    bit    [31:0] table_copy  [2][128][4];
    held_t        held;
    int           cases;
    int           waited;
    int           wrong;
    int           worst_after;
    int           min_waited;

    function new(rdo_env env);
      super.new(env);
      cases = 0;
      waited = 0;
      wrong = 0;
      worst_after = -1;
      min_waited = arg("min_waited", 1);
    endfunction

    function int reset_cycles();
      if (arg("cycles", 0) > 0) return arg("cycles", 0);
      return urange(1, 4);
    endfunction

    function bit [31:0] cal_address(int kind, int qubit, int word);
      return {22'd0, 1'(kind), 7'(qubit), 2'(word)};
    endfunction

    // Feedback on with every codeword nonzero, and the whole table written from our own copy
    task prepare();
      env.all_codewords = 1;
      env.feedback_enable_percent = 100;
      env.start();
      rdo_gen_init(env.seed, real'(arg("spread_percent", 30)) / 100.0, 0.0);
      for (int kind = 0; kind < 2; kind++) begin
        for (int qubit = 0; qubit < qubits_of(kind); qubit++) begin
          bit [127:0] words;
          words = env.cal_entry(kind, qubit);
          env.write_cal_entry(kind, qubit, words);
          for (int word = 0; word < 4; word++) begin
            table_copy[kind][qubit][word] = words[32*word+:32] & WRITABLE[word];
          end
        end
      end
      env.configure(1, 0);
      configure_after_reset();
    endtask

    // The model's CAL_ADDR is back at its reset value when a held write completes, so it takes
    // the write at the address of the setup cycle
    function void mirror_write(bit [31:0] address, bit [31:0] data, bit [3:0] strobe);
      bit [31:0] live;
      live = env.scoreboard.cal_addr;
      env.scoreboard.cal_addr = address;
      env.scoreboard.on_write(REG_CAL_DATA, data, strobe);
      env.scoreboard.cal_addr = live;
    endfunction

    // Edges of the reset seen by a held transfer, and its completion
    virtual function void note_reset();
      held.reset = env.vif.clk_cycle;
    endfunction

    virtual function void mirror_held(bit [7:0] address, bit [31:0] data, bit [3:0] strobe,
                                      bit [31:0] mirror_address);
      mirror_write(mirror_address, data, strobe);
    endfunction

    task watch_transfer(bit is_write, bit [7:0] address, bit [31:0] data, bit [3:0] strobe,
                        bit [31:0] mirror_address, longint give_up);
      while (held.done < 0 || held.reset_end < 0) begin
        @(posedge env.vif.clk);
        if (!env.vif.rst_n && held.reset < 0) note_reset();
        if (env.vif.rst_n && held.reset >= 0 && held.reset_end < 0) begin
          held.reset_end = env.vif.clk_cycle;
        end
        if (held.done < 0) begin
          if (env.vif.pready) begin
            held.done  = env.vif.clk_cycle;
            held.data  = env.vif.prdata;
            held.error = env.vif.pslverr;
            if (is_write && held.data != 0) begin
              rdo_log::fail($sformatf("PRDATA %h in the access phase of a write", held.data));
            end
            if (is_write && !held.error) mirror_held(address, data, strobe, mirror_address);
            #1;
            env.apb.idle_bus();
            env.apb.aligned_time = longint'($time);
            env.apb.accesses++;
            env.apb.locked = 0;
          end else if (env.vif.prdata != 0 || env.vif.pslverr) begin
            rdo_log::fail($sformatf(
                          "PRDATA %h PSLVERR %0d with PREADY low", env.vif.prdata, env.vif.pslverr
                          ));
          end else if (env.vif.clk_cycle > give_up) begin
            rdo_log::fail($sformatf(
                          "transfer to %h: PREADY still low %0d cycles after its setup",
                          address,
                          env.vif.clk_cycle - held.setup
                          ));
          end
        end
      end
    endtask

    // One transfer with rst_n sampled low first at edge setup + offset, low for the given
    // cycles. The master holds the transfer until PREADY, across the reset.
    task held_access(bit is_write, bit [7:0] address, bit [31:0] data, bit [3:0] strobe,
                     bit [31:0] mirror_address, int offset, int cycles);
      longint give_up;
      while (env.apb.locked) @(posedge env.vif.clk);
      env.apb.locked = 1;
      if (env.apb.aligned_time != longint'($time)) begin
        @(posedge env.vif.clk);
        #1;
      end
      env.vif.psel = 1;
      env.vif.penable = 0;
      env.vif.pwrite = is_write;
      env.vif.paddr = address;
      env.vif.pwdata = is_write ? data : $urandom;
      env.vif.pstrb = is_write ? strobe : 4'd0;
      env.vif.pprot = 3'($urandom);
      @(posedge env.vif.clk);
      held.setup = env.vif.clk_cycle;
      held.reset = -1;
      held.reset_end = -1;
      held.done = -1;
      held.data = 0;
      held.error = 0;
      if (!env.vif.rst_n) rdo_log::fail("held transfer set up in reset");
      give_up = held.setup + longint'(offset) + longint'(cycles) + 40;
      #1;
      env.vif.penable = 1;
      fork
        begin
          repeat (offset - 2) @(posedge env.vif.clk);
          env.source.drop_queue();
          env.core_reset(cycles);
        end
        begin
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
    endtask

    function bit was_waiting();
      return held.done > held.reset;
    endfunction

    // A transfer still waiting at edge R stays quiet up to edge H + 1 and then completes within
    // the wait bound
    function bit timing_ok(int bound, string what);
      int after;
      if (!was_waiting()) return 1;
      after = int'(held.done - held.reset_end) - 2;
      if (after > worst_after) worst_after = after;
      if (after < 0) begin
        $display("[%0t] %s: PREADY high at edge H + %0d, inside the quiet period", $time, what,
                 held.done - held.reset_end);
        return 0;
      end
      if (after > bound) begin
        $display("[%0t] %s: %0d wait states after edge H + 1, at most %0d allowed", $time, what,
                 after, bound);
        return 0;
      end
      return 1;
    endfunction

    function string edges();
      string done;
      if (was_waiting()) done = $sformatf("PREADY at H + %0d", held.done - held.reset_end);
      else done = $sformatf("PREADY at setup + %0d", held.done - held.setup);
      return $sformatf(
          "setup at edge %0d, R = setup + %0d, H = R + %0d, %s",
          held.setup,
          held.reset - held.setup,
          held.reset_end - held.reset,
          done
      );
    endfunction

    // The register cleared by the reset, read before anything writes it again
    task expect_cleared(bit [7:0] address, string what, inout bit ok);
      bit [31:0] value;
      env.apb.read(address, value);
      if (value != 0) begin
        $display("[%0t] %s: register %h reads %h after the reset, expected 0", $time, what,
                 address, value);
        ok = 0;
      end
    endtask

    task report_counts(string what);
      $display(
          "%s: %0d accesses, %0d waiting when the reset began, %0d wrong, worst %0d wait states after H + 1",
          what, cases, waited, wrong, worst_after);
      if (wrong > 0) rdo_log::fail($sformatf("%0d of %0d accesses went wrong", wrong, cases));
      if (waited < min_waited) begin
        rdo_log::fail($sformatf(
                      "%0d of %0d accesses were waiting when the reset began, %0d needed",
                      waited,
                      cases,
                      min_waited
                      ));
      end
    endtask
  endclass

  // CAL_DATA writes or reads waiting for their bank behind lookups when the core is reset
  class test_reset_cal extends rdo_memory_reset_test;
    string access;
    bit    is_write;
    int    busy_bank;

    function new(rdo_env env);
      super.new(env);
      if (!$value$plusargs("access=%s", access)) access = "write";
      if (access != "write" && access != "read") rdo_log::fail({"unknown access ", access});
      is_write  = access == "write";
      busy_bank = 0;
    endfunction

    // A wrong word is reported and put back, so that traffic and later checks go on
    task expect_word(int kind, int qubit, int word, string what, inout bit ok);
      bit [31:0] value;
      env.apb.write(REG_CAL_ADDR, cal_address(kind, qubit, word));
      env.apb.read(REG_CAL_DATA, value);
      if (value != table_copy[kind][qubit][word]) begin
        $display("[%0t] %s: kind %0d qubit %0d word %0d reads %h, expected %h", $time, what, kind,
                 qubit, word, value, table_copy[kind][qubit][word]);
        env.apb.write(REG_CAL_DATA, table_copy[kind][qubit][word]);
        ok = 0;
      end
    endtask

    // Every strobed lane gets a low nibble, writable in every word, that differs from both the
    // addressed word and entry 0 word 0, so a write that lands on either word shows
    function bit [31:0] draw_data(bit [31:0] old_word, bit [3:0] strobe);
      bit [31:0] data;
      data = $urandom;
      for (int lane = 0; lane < 4; lane++) begin
        if (strobe[lane]) begin
          do begin
            data[8*lane+:4] = 4'($urandom);
          end while (data[8*lane+:4] == old_word[8*lane+:4] ||
                     data[8*lane+:4] == table_copy[0][0][0][8*lane+:4]);
        end
      end
      return data;
    endfunction

    function bit changes(bit [31:0] old_word, bit [31:0] data, bit [3:0] strobe, int word);
      return (env.scoreboard.merge(old_word, data, strobe) & WRITABLE[word]) != old_word;
    endfunction

    task one_case(int index);
      int kind;
      int qubit;
      int word;
      int offset;
      int cycles;
      bit [31:0] address;
      bit [31:0] data;
      bit [3:0] strobe;
      bit [31:0] old_word;
      longint target;
      bit ok;
      string what;

      // The first write is the one that showed the fault; the rest are drawn
      if (is_write && index == 0) begin
        address = 32'h2B2;
        kind    = 1;
        qubit   = 44;
        word    = 2;
        data    = 32'h0848_085C;
        strobe  = 4'hF;
      end else begin
        do begin
          kind  = urange(0, 1);
          qubit = urange(0, qubits_of(kind) - 1);
          word  = urange(0, 3);
        end while (table_copy[kind][qubit][word] == table_copy[0][0][0]);
        address = cal_address(kind, qubit, word);
        strobe  = chance(50) ? 4'hF : 4'(urange(1, 14));
        data    = draw_data(table_copy[kind][qubit][word], strobe);
      end
      old_word = table_copy[kind][qubit][word];
      offset = urange(2, 4);
      cycles = reset_cycles();
      what = $sformatf("%s %0d (kind %0d qubit %0d word %0d)", access, index, kind, qubit, word);
      if (is_write) begin
        bit telling;
        telling = changes(old_word, data, strobe, word) &&
            changes(table_copy[0][0][0], data, strobe, 0);
        rdo_log::check(telling, $sformatf("%s: data %h does not tell the words apart", what, data));
      end

      // A readout of the other kind keeps every bank busy and never looks the word up
      target = env.source.beats_sent + longint'(urange(4, 12));
      env.push(1 - kind, 1);
      while (env.source.beats_sent < target) @(posedge env.vif.fe_clk);
      env.apb.write(REG_CAL_ADDR, address);
      held_access(is_write, REG_CAL_DATA, data, strobe, address, offset, cycles);
      cases++;
      if (was_waiting()) waited++;
      if (was_waiting() && held.reset - held.setup > longint'(CAL_FREE_WAITS)) busy_bank++;
      ok = timing_ok(CAL_WAIT_LIMIT, what);
      if (held.error) begin
        $display("[%0t] %s: PSLVERR (%s)", $time, what, edges());
        ok = 0;
      end else if (is_write) begin
        table_copy[kind][qubit][word] = env.scoreboard.merge(old_word, data, strobe) &
            WRITABLE[word];
      end else if (held.data != old_word) begin
        $display("[%0t] %s: read %h, expected %h%s (%s)", $time, what, held.data, old_word,
                 held.data == table_copy[0][0][0] ? ", entry 0 word 0" : "", edges());
        ok = 0;
      end
      if (arg("show_cases", 0) != 0) $display("[%0t] %s: %s", $time, what, edges());

      resync();
      configure_after_reset();
      expect_cleared(REG_CAL_ADDR, what, ok);
      expect_word(kind, qubit, word, what, ok);
      expect_word(0, 0, 0, what, ok);
      for (int other = 1; other < 4; other++) begin
        expect_word(kind, qubit, (word + other) % 4, what, ok);
      end
      repeat (2) begin
        int other_kind;
        other_kind = urange(0, 1);
        expect_word(other_kind, urange(0, qubits_of(other_kind) - 1), urange(0, 3), what, ok);
      end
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
      count = arg("accesses", 24);
      prepare();
      for (int index = 0; index < count; index++) one_case(index);
      check_table();
      $display("%0d of the waiting accesses had more wait states than a free bank gives",
               busy_bank);
      report_counts({"CAL_DATA ", access, "s"});
      rdo_log::check(busy_bank > 0, "no access was waiting behind a lookup when the reset began");
      env.finish($sformatf(
                 "%0d CAL_DATA %ss held across core resets, %0d waiting when the reset began",
                 cases,
                 access,
                 waited
                 ));
    endtask
  endclass

  // SHOT_IQ and SHOT_STATE reads waiting behind log writes when the core is reset
  class test_reset_shot extends rdo_memory_reset_test;
    int qubit;
    int first;
    int useful[$];
    int waited_iq;
    int waited_state;

    function new(rdo_env env);
      super.new(env);
      waited_iq = 0;
      waited_state = 0;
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

    // Entry of the log since its last start, from the results sent and the model's discriminator
    function bit [31:0] logged(int entry, bit iq);
      rdo_readout readout;
      int i;
      int q;
      if (first + entry >= env.scoreboard.readouts.size()) begin
        rdo_log::fail($sformatf("shot entry %0d read before its readout arrived", entry));
      end
      readout = env.scoreboard.readouts[first+entry];
      if (readout.kind != int'(KIND_MEASURE) || readout.results() <= qubit) begin
        rdo_log::fail($sformatf("readout of shot entry %0d lacks qubit %0d", entry, qubit));
      end
      i = readout.i_value[qubit];
      q = readout.q_value[qubit];
      if (iq) return {16'(q), 16'(i)};
      return 32'(rdo_model_state(int'(KIND_MEASURE), qubit, i, q));
    endfunction

    // Beats accepted once the logged qubit's group is complete in the given readout
    function longint group_beat(longint base, int readout);
      int beat;
      beat = readout * int'(MEASURE_BEATS) + 2 * (qubit / 4) + 2;
      return base + longint'(beat);
    endfunction

    task wait_group(longint base, int readout);
      longint target;
      target = group_beat(base, readout);
      while (env.source.beats_sent < target) begin
        @(posedge env.vif.fe_clk);
        #2;
      end
    endtask

    // Delays from the group's beat to a read's setup that meet the log write, found by reading
    // with the log running and no reset
    task learn_delays();
      longint base;
      bit hit[DELAYS];
      env.apb.write(REG_SHOT_CTRL, shot_ctrl());
      env.apb.write(REG_SHOT_ADDR, 0);
      first = env.scoreboard.readouts.size();
      base  = env.source.beats_sent;
      env.push_shaped(int'(KIND_MEASURE), 1, forced(0));
      for (int readout = 1; readout <= LEARN_TRIES * DELAYS; readout++) begin
        env.push_shaped(int'(KIND_MEASURE), 0, forced(1));
      end
      env.push(int'(KIND_DATA), 0);
      foreach (hit[delay]) hit[delay] = 0;
      for (int attempt = 0; attempt < LEARN_TRIES * DELAYS; attempt++) begin
        bit [31:0] value;
        bit iq;
        iq = attempt % 2 == 0;
        wait_group(base, attempt + 1);
        repeat (attempt / LEARN_TRIES) @(posedge env.vif.clk);
        env.apb.read(iq ? REG_SHOT_IQ : REG_SHOT_STATE, value);
        rdo_log::check(value == logged(0, iq), $sformatf(
                       "shot entry 0 reads %h under logging, expected %h", value, logged(0, iq)));
        if (env.apb.last_waits > 1) hit[attempt/LEARN_TRIES] = 1;
      end
      foreach (hit[delay]) if (hit[delay]) useful.push_back(delay);
      resync();
      foreach (useful[index])
        $display("a shot log read %0d cycles after the group waits", useful[index]);
      rdo_log::check(useful.size() > 0, "no shot log read waited behind a log write");
    endtask

    task expect_entry(int entry, string what, inout bit ok);
      bit [31:0] value;
      env.apb.write(REG_SHOT_ADDR, entry);
      for (int pass = 0; pass < 2; pass++) begin
        env.apb.read(pass == 0 ? REG_SHOT_IQ : REG_SHOT_STATE, value);
        if (value != logged(entry, pass == 0)) begin
          $display("[%0t] %s: shot entry %0d %s reads %h, expected %h", $time, what, entry,
                   pass == 0 ? "SHOT_IQ" : "SHOT_STATE", value, logged(entry, pass == 0));
          ok = 0;
        end
      end
    endtask

    task one_case(int index);
      bit iq;
      int entry;
      int readout;
      int opening;
      int delay;
      longint base;
      bit ok;
      string what;
      iq   = index % 2 == 0;
      what = $sformatf("%s read %0d", iq ? "SHOT_IQ" : "SHOT_STATE", index);

      // Log restarted; entry 0 in state 0 and the rest in state 1, so entry 0 always differs
      env.apb.write(REG_SHOT_CTRL, shot_ctrl());
      first   = env.scoreboard.readouts.size();
      base    = env.source.beats_sent;
      opening = env.rounds_pushed;
      env.push_shaped(int'(KIND_MEASURE), 1, forced(0));
      for (int count = 1; count < SHOT_READOUTS; count++) begin
        env.push_shaped(int'(KIND_MEASURE), 0, forced(1));
      end
      env.wait_round(opening + 4);
      entry = urange(1, 3);
      for (int tries = 0; tries < 3 && logged(entry, iq) == logged(0, iq); tries++) begin
        entry = entry % 3 + 1;
      end
      rdo_log::check(logged(entry, iq) != logged(0, iq), $sformatf(
                     "%s: entries 1 to 3 all equal entry 0", what));
      env.apb.write(REG_SHOT_ADDR, entry);

      // The read meets the log write of the next readout whose group has not come yet
      readout = 5;
      while (env.source.beats_sent >= group_beat(base, readout)) readout++;
      rdo_log::check(readout < SHOT_READOUTS - 1, $sformatf("%s: the readouts ran out", what));
      wait_group(base, readout);
      delay = useful[urange(0, useful.size()-1)];
      repeat (delay) @(posedge env.vif.clk);
      held_access(0, iq ? REG_SHOT_IQ : REG_SHOT_STATE, 0, 0, 0, 2, reset_cycles());
      cases++;
      if (was_waiting()) begin
        waited++;
        if (iq) waited_iq++;
        else waited_state++;
      end
      ok = timing_ok(SHOT_WAIT_LIMIT, what);
      if (held.error || held.data != logged(entry, iq)) begin
        string seen;
        seen = $sformatf("%h", held.data);
        if (held.error) seen = {seen, " with PSLVERR"};
        if (held.data == logged(0, iq)) seen = {seen, ", entry 0"};
        $display("[%0t] %s of entry %0d: %s, expected %h (%s)", $time, what, entry, seen, logged(
                 entry, iq), edges());
        ok = 0;
      end
      if (arg("show_cases", 0) != 0) $display("[%0t] %s: %s", $time, what, edges());

      // Entries keep their values through the reset
      resync();
      configure_after_reset();
      expect_cleared(REG_SHOT_ADDR, what, ok);
      expect_entry(entry, what, ok);
      expect_entry(0, what, ok);
      if (!ok) begin
        $display("[%0t] %s went wrong: entry %0d, %s", $time, what, entry, edges());
        wrong++;
      end
    endtask

    virtual task run();
      int count;
      count = arg("reads", 32);
      // Reads met no log write of the first groups of a readout at any delay, so the qubit sits
      // in the middle, early enough that the reset still falls inside its readout
      qubit = arg("qubit", urange(40, 68));
      prepare();
      learn_delays();
      for (int index = 0; index < count; index++) one_case(index);
      $display("waiting when the reset began: %0d SHOT_IQ, %0d SHOT_STATE", waited_iq,
               waited_state);
      report_counts("shot log reads");
      rdo_log::check(waited_iq >= min_waited && waited_state >= min_waited, $sformatf(
                     "%0d SHOT_IQ and %0d SHOT_STATE reads waiting when the reset began",
                     waited_iq,
                     waited_state
                     ));
      env.finish($sformatf(
                 "%0d shot log reads of measure qubit %0d held across core resets, %0d waiting",
                 cases,
                 qubit,
                 waited
                 ));
    endtask
  endclass

  function automatic rdo_test memory_reset_test(string name, rdo_env env);
    case (name)
      "reset_cal": begin
        test_reset_cal test;
        test = new(env);
        return test;
      end
      "reset_shot": begin
        test_reset_shot test;
        test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
