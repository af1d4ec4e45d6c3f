// Register tests: reset values, byte strobes, W1C and RC, PSLVERR, irq, calibration, shot log,
// and writes in every phase of an experiment
package rdo_tests_regs_pkg;
  import ufd_rdo_pkg::*;
  import rdo_tb_pkg::*;
  import rdo_tb_source_pkg::*;
  import rdo_tb_env_pkg::*;

  localparam int RW_REGISTERS = 7;
  localparam logic [7:0] RW_OFFSETS[RW_REGISTERS] = '{
      REG_CTRL,
      REG_NEXT_EXP,
      REG_CODEWORDS,
      REG_IRQ_ENABLE,
      REG_CAL_ADDR,
      REG_SHOT_CTRL,
      REG_SHOT_ADDR
  };

  class rdo_register_test extends rdo_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    // Value that a RW register holds after the writes so far
    function bit [31:0] stored(bit [7:0] offset);
      case (offset)
        REG_CTRL: return env.scoreboard.ctrl;
        REG_NEXT_EXP: return env.scoreboard.next_exp;
        REG_CODEWORDS: return env.scoreboard.codewords;
        REG_IRQ_ENABLE: return env.scoreboard.irq_enable;
        REG_CAL_ADDR: return env.scoreboard.cal_addr;
        REG_SHOT_CTRL: return env.scoreboard.shot_ctrl;
        REG_SHOT_ADDR: return env.scoreboard.shot_addr;
        default: return 0;
      endcase
    endfunction

    task check_reset_values(string when);
      env.apb.expect_read(REG_ID, ID_VALUE, when);
      foreach (RW_OFFSETS[index]) begin
        env.apb.expect_read(RW_OFFSETS[index], RW_OFFSETS[index] == REG_CTRL ? CTRL_RESET : 0,
                            when);
      end
      env.apb.expect_read(REG_STATUS, 0, when);
      env.apb.expect_read(REG_FLAGS, 0, when);
      env.apb.expect_read(REG_LOGICAL, 0, when);
      env.apb.expect_read(REG_SHOT_STATUS, 0, when);
      for (bit [7:0] offset = REG_READOUTS; offset <= REG_LOGICAL_RESULTS; offset += 4) begin
        env.apb.expect_read(offset, 0, when);
      end
    endtask

    task select_cal(int kind, int qubit, int word);
      env.apb.write(REG_CAL_ADDR, {22'd0, 1'(kind), 7'(qubit), 2'(word)});
    endtask

    task expect_cal(int kind, int qubit, int word, string what);
      select_cal(kind, qubit, word);
      env.apb.expect_read(REG_CAL_DATA, env.scoreboard.cal_table[kind][qubit][word], what);
    endtask
  endclass

  // Reset values, then configuration back to them on rst_n while the table keeps its contents
  class test_reg_reset extends rdo_register_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      env.start();
      check_reset_values("after power-up");
      foreach (RW_OFFSETS[index]) env.apb.write(RW_OFFSETS[index], $urandom);
      foreach (RW_OFFSETS[index]) begin
        env.apb.expect_read(RW_OFFSETS[index], stored(RW_OFFSETS[index]), "after a write");
      end
      env.apb.expect_read(8'h03, ID_VALUE, "ID with address bits 1:0 set");
      for (int word = 0; word < CAL_WORDS; word++) begin
        select_cal(1, 7, word);
        env.apb.write(REG_CAL_DATA, $urandom);
      end
      env.core_reset(arg("reset_cycles", 3));
      check_reset_values("after rst_n");
      for (int word = 0; word < CAL_WORDS; word++) expect_cal(1, 7, word, "table across rst_n");
      env.finish("reset values checked before and after rst_n");
    endtask
  endclass

  // Byte strobes on every RW register and on CAL_DATA; PSTRB ignored on RC registers
  class test_reg_strobes extends rdo_register_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      int kind;
      int qubit;
      int word;
      setup(1, 0);
      for (int pass = 0; pass < arg("passes", 12); pass++) begin
        foreach (RW_OFFSETS[index]) begin
          env.apb.write(RW_OFFSETS[index], $urandom, 4'($urandom));
          env.apb.expect_read(RW_OFFSETS[index], stored(RW_OFFSETS[index]),
                              "after a strobed write");
        end
        kind  = urange(0, 1);
        qubit = urange(0, qubits_of(kind) - 1);
        word  = urange(0, 3);
        select_cal(kind, qubit, word);
        env.apb.write(REG_CAL_DATA, $urandom, 4'($urandom));
        expect_cal(kind, qubit, word, "CAL_DATA after a strobed write");
      end

      // The table changed under strobes, so traffic checks it against the model
      env.apb.write(REG_CTRL, 32'h5);
      env.apb.write(REG_NEXT_EXP, 32'h0);
      env.push(KIND_MEASURE, 1);
      env.source.push_stray(2);
      env.push(KIND_DATA, 0);
      env.wait_quiet();
      rdo_log::check(env.model_counter(REG_FRAMING_ERRS) == 1, "no framing error to clear");
      env.apb.write(REG_FRAMING_ERRS, $urandom, 4'd0);
      env.apb.expect_read(REG_FRAMING_ERRS, 0, "RC counter after a write with PSTRB 0");
      env.apb.write(REG_READOUTS, 0, 4'd1);
      env.apb.expect_read(REG_READOUTS, 0, "RC counter after a write of 0");
      env.finish("strobes checked on every RW register, CAL_DATA and RC counters");
    endtask
  endclass

  // W1C flags and RC counters, each checked against the model
  class test_reg_clear extends rdo_register_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      bit [31:0] flags;
      setup(1, 0);
      env.apb.write(REG_NEXT_EXP, 32'h2);
      env.push(KIND_MEASURE, 1);
      env.push(KIND_MEASURE, 0);
      env.source.push_stray(3);
      env.push(KIND_MEASURE, 1);
      env.push(KIND_DATA, 0);
      env.wait_quiet();
      env.check_registers();
      env.apb.read(REG_FLAGS, flags);
      rdo_log::check(flags[FLAG_FRAMING] && flags[FLAG_SEQUENCE] && flags[FLAG_LOGICAL], $sformatf(
                     "FLAGS %h, framing, sequence and logical expected", flags));
      env.apb.write(REG_FLAGS, 32'h0);
      env.check_registers();
      env.apb.write(REG_FLAGS, 32'h1 << FLAG_SEQUENCE);
      env.check_registers();
      env.apb.read(REG_FLAGS, flags);
      rdo_log::check(!flags[FLAG_SEQUENCE] && flags[FLAG_FRAMING], "W1C cleared the wrong flags");
      env.apb.write(REG_FLAGS, 32'hFFFF_FFFF);
      env.apb.expect_read(REG_FLAGS, 0, "FLAGS after writing ones");
      for (int index = 0; index < TRACKED_COUNTERS; index++) begin
        env.apb.write(TRACKED_OFFSETS[index], $urandom, 4'($urandom));
      end
      env.apb.write(REG_STALL_CYCLES, $urandom);
      env.check_registers();
      for (bit [7:0] offset = REG_READOUTS; offset <= REG_LOGICAL_RESULTS; offset += 4) begin
        env.apb.expect_read(offset, 0, "counter after its clear");
      end
      env.push(KIND_DATA, 1);
      env.wait_quiet();
      env.apb.expect_read(REG_READOUTS, 1, "READOUTS counts again after its clear");
      env.finish("W1C flags and RC counters checked");
    endtask
  endclass

  // PSLVERR: unmapped offsets and calibration entries outside the table
  class test_reg_pslverr extends rdo_register_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    task expect_error(bit is_write, bit [7:0] address);
      bit [31:0] data;
      bit error;
      env.apb.access(is_write, address, $urandom, 4'hF, data, error);
      rdo_log::check(error, $sformatf(
                     "no PSLVERR for %s of %h", is_write ? "a write" : "a read", address));
      rdo_log::check(data == 0, $sformatf("PRDATA %h with PSLVERR at %h", data, address));
      rdo_log::check(env.apb.last_waits == 0, $sformatf(
                     "%0d wait states on PSLVERR at %h", env.apb.last_waits, address));
    endtask

    virtual task run();
      bit [7:0] unmapped[$];
      int errors;
      setup(1, 0);
      foreach (RW_OFFSETS[index]) env.apb.write(RW_OFFSETS[index], $urandom);
      unmapped = '{8'h3C, 8'h3D, 8'h68, 8'h6C, 8'h80, 8'hA4, 8'hFC};
      errors   = 0;
      foreach (unmapped[index]) begin
        expect_error(1, unmapped[index]);
        expect_error(0, unmapped[index]);
        errors += 2;
      end
      foreach (RW_OFFSETS[index]) begin
        env.apb.expect_read(RW_OFFSETS[index], stored(RW_OFFSETS[index]), "after unmapped writes");
      end

      // Entries past the table: measure qubits 120 to 127, data qubits 121 to 127
      for (int kind = 0; kind < 2; kind++) begin
        for (int qubit = qubits_of(kind); qubit < 128; qubit++) begin
          int word;
          word = urange(0, 3);
          select_cal(kind, qubit, word);
          expect_error(1, REG_CAL_DATA);
          expect_error(0, REG_CAL_DATA);
          errors += 2;
        end
      end
      for (int kind = 0; kind < 2; kind++) begin
        for (int qubit = 0; qubit < qubits_of(kind); qubit += 1 + (qubit < 100 ? 7 : 0)) begin
          for (int word = 0; word < CAL_WORDS; word++)
          expect_cal(kind, qubit, word, "table after PSLVERR");
        end
      end
      rdo_log::check(env.apb.errors_seen == errors, "PSLVERR count differs");
      env.apb.write(REG_CTRL, 32'h5);
      env.run_experiments(2, 2, 4);
      env.finish($sformatf("%0d transfers answered with PSLVERR", errors));
    endtask
  endclass

  // irq follows FLAGS and IRQ_ENABLE
  class test_irq extends rdo_register_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      int raised;
      setup(1, 0);
      raised = 0;
      env.apb.write(REG_IRQ_ENABLE, 32'h1 << FLAG_LOGICAL);
      env.check_registers();
      rdo_log::check(!env.vif.irq, "irq high with no flag");
      env.run_experiments(1, 2, 3);
      env.wait_quiet();
      env.check_registers();
      rdo_log::check(env.vif.irq, "irq low after a logical result");
      raised++;
      env.apb.write(REG_FLAGS, 32'h1 << FLAG_LOGICAL);
      env.check_registers();
      rdo_log::check(!env.vif.irq, "irq high after the flag was cleared");
      env.apb.write(REG_IRQ_ENABLE, 32'h1 << FLAG_FRAMING);
      env.push(KIND_MEASURE, 1);
      env.source.push_stray(1);
      env.push(KIND_DATA, 0);
      env.wait_quiet();
      env.check_registers();
      rdo_log::check(env.vif.irq, "irq low after a framing error");
      raised++;
      env.apb.write(REG_IRQ_ENABLE, 32'h0);
      env.check_registers();
      rdo_log::check(!env.vif.irq, "irq high with every enable clear");
      env.apb.write(REG_IRQ_ENABLE, 32'h1 << FLAG_DECODER);
      env.decoder.record_error_next = 1;
      env.push(KIND_DATA, 1);
      env.wait_quiet();
      env.check_registers();
      rdo_log::check(env.vif.irq, "irq low after a decoder error");
      raised++;
      env.finish($sformatf("irq raised and cleared %0d times", raised));
    endtask
  endclass

  // Calibration read-back, quiet and under traffic
  class test_cal_readback extends rdo_register_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      int quiet_worst;
      setup(1, 0);
      for (int kind = 0; kind < 2; kind++) begin
        for (int qubit = 0; qubit < qubits_of(kind); qubit++) begin
          for (int word = 0; word < CAL_WORDS; word++) expect_cal(kind, qubit, word, "read-back");
        end
      end
      quiet_worst = env.apb.worst_cal_waits;
      rdo_log::check(quiet_worst == 2, $sformatf(
                     "CAL_DATA took %0d wait states with no readout", quiet_worst));
      fork
        env.run_experiments(arg("experiments", 4), 5, 12);
        begin
          repeat (arg(
              "reads", 300
          )) begin
            int kind;
            int qubit;
            kind  = urange(0, 1);
            qubit = urange(0, qubits_of(kind) - 1);
            expect_cal(kind, qubit, urange(0, 3), "read-back under traffic");
          end
        end
      join
      env.finish(
          $sformatf(
          "CAL_DATA wait states: %0d quiet, %0d under traffic", quiet_worst, env.apb.worst_cal_waits
          ));
    endtask
  endclass

  // Shot log of one qubit: entries in order with I, Q and state, the 256-entry limit, stop
  class test_shot_log extends rdo_register_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      int kind;
      int qubit;
      int readouts;
      int expected;
      int logged;
      int index;
      bit [31:0] value;
      setup(1, 0);
      kind = arg("kind", urange(0, 1));
      qubit = arg("qubit", urange(0, qubits_of(kind) - 1));
      readouts = arg("readouts", 20);
      env.apb.write(REG_SHOT_CTRL, {23'd0, 1'b1, 1'(kind), 7'(qubit)});
      env.apb.write(REG_NEXT_EXP, 32'h0);
      if (kind == int'(KIND_DATA)) begin
        for (int count = 0; count < readouts; count++) env.push(KIND_DATA, 1);
      end else begin
        for (int count = 0; count < readouts; count++) env.push(KIND_MEASURE, count % 20 == 0);
        env.push(KIND_DATA, 0);
      end
      env.wait_quiet();
      expected = readouts < SHOT_DEPTH ? readouts : SHOT_DEPTH;
      env.apb.expect_read(REG_SHOT_STATUS, expected, "entries logged");
      index  = 0;
      logged = 0;
      foreach (env.scoreboard.readouts[number]) begin
        rdo_readout readout;
        readout = env.scoreboard.readouts[number];
        if (readout.kind == kind && readout.results() > qubit && logged < expected) begin
          int state;
          state = rdo_model_state(kind, qubit, readout.i_value[qubit], readout.q_value[qubit]);
          env.apb.write(REG_SHOT_ADDR, logged);
          env.apb.read(REG_SHOT_IQ, value);
          rdo_log::check(value == {16'(readout.q_value[qubit]), 16'(readout.i_value[qubit])},
                         $sformatf("shot entry %0d reads %h", logged, value));
          env.apb.read(REG_SHOT_STATE, value);
          rdo_log::check(value == 32'(state), $sformatf(
                         "shot entry %0d state %0d, expected %0d", logged, value, state));
          logged++;
        end
      end
      rdo_log::check(logged == expected, "fewer results of the qubit than logged");
      rdo_log::check(
          env.apb.worst_shot_waits == 1, $sformatf(
          "shot log reads took up to %0d wait states with no readout", env.apb.worst_shot_waits));

      // Stopped: nothing more is logged; restarted: the log starts empty
      env.apb.write(REG_SHOT_CTRL, {23'd0, 1'b0, 1'(kind), 7'(qubit)});
      env.push(KIND_DATA, 1);
      env.push(KIND_MEASURE, 1);
      env.push(KIND_DATA, 0);
      env.wait_quiet();
      env.apb.expect_read(REG_SHOT_STATUS, expected, "log stopped");
      env.apb.write(REG_SHOT_CTRL, {23'd0, 1'b1, 1'(kind), 7'(qubit)});
      env.apb.expect_read(REG_SHOT_STATUS, 0, "log restarted");
      env.finish($sformatf(
                 "shot log of kind %0d qubit %0d: %0d entries read back", kind, qubit, logged));
    endtask
  endclass

  // Register writes in every phase of an experiment: NEXT_EXP, CTRL, CODEWORDS and CAL_DATA
  class test_reg_phases extends rdo_register_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    task random_write();
      int choice;
      choice = arg("write_only", -1);
      if (choice < 0) choice = urange(0, 2);
      case (choice)
        0: env.apb.write(REG_CTRL, {29'd0, 1'b1, env.scoreboard.ctrl[1], 1'(urange(0, 1))});
        1: env.apb.write(REG_CODEWORDS, $urandom);
        default: begin
          int qubit;
          qubit = urange(0, DATA_QUBITS - 1);
          env.write_cal_entry(KIND_DATA, qubit, env.cal_entry(KIND_DATA, qubit));
        end
      endcase
    endtask

    virtual task run();
      int experiments;
      int writes;
      env.feedback_enable_percent = 70;
      env.leak_percent = arg("leak", 5);
      setup(1, 1'(arg("leak_value", 0)));
      env.apb.write(REG_NEXT_EXP, {30'd0, 1'(urange(0, 1)), 1'(urange(0, 1))});
      experiments = arg("experiments", 8);
      writes = 0;
      for (int count = 0; count < experiments; count++) begin
        int rounds;
        int opening;
        rounds = urange(6, 14);
        while (!env.source.idle()) env.wait_clk(1);
        env.wait_clk(40);
        opening = env.rounds_pushed;
        env.push(KIND_MEASURE, 1);
        fork
          random_write();
        join_none
        env.wait_round(opening);
        env.apb.write(REG_NEXT_EXP, {30'd0, 1'(urange(0, 1)), 1'(urange(0, 1))});
        for (int round = 1; round < rounds - 1; round++) env.push(KIND_MEASURE, 0);
        repeat (urange(
            2, 6
        )) begin
          env.wait_clk(urange(3, 60));
          random_write();
          writes++;
        end
        while (!env.source.idle()) env.wait_clk(1);
        env.push(KIND_DATA, 0);
        env.wait_clk(urange(0, 20));
        env.apb.write(REG_CODEWORDS, $urandom);
        writes++;
      end
      env.wait_quiet();
      rdo_log::check(env.scoreboard.logical_checked == experiments, "logical results missing");
      env.finish($sformatf(
                 "%0d writes during traffic, %0d taken by a group already in flight",
                 writes,
                 env.scoreboard.free_writes_early
                 ));
    endtask
  endclass

  // NEXT_EXP written before, inside and after the sampling window of an experiment's opening
  class test_next_exp extends rdo_register_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    task wait_first_feedback(longint seen);
      while (env.scoreboard.feedback_checked + env.scoreboard.dut_feedback.size() <= seen) begin
        env.wait_clk(1);
      end
    endtask

    virtual task run();
      int experiments;
      int taken_new;
      int taken_old;
      bit [31:0] old_value;
      bit [31:0] new_value;
      bit [31:0] status;
      setup(1, 0);
      experiments = arg("experiments", 12);
      taken_new   = 0;
      taken_old   = 0;
      old_value   = 0;
      env.apb.write(REG_NEXT_EXP, old_value);
      for (int count = 0; count < experiments; count++) begin
        int phase;
        longint beats_before;
        longint feedback_before;
        int opening;
        phase = count % 3;
        new_value = 32'(urange(0, 3));
        if (new_value == old_value) new_value ^= 32'h1;
        beats_before = env.source.beats_sent;
        feedback_before = env.scoreboard.feedback_checked + env.scoreboard.dut_feedback.size();
        opening = env.rounds_pushed;
        if (phase == 0) env.apb.write(REG_NEXT_EXP, new_value);
        env.push(KIND_MEASURE, 1);
        if (phase == 1) begin
          while (env.source.beats_sent <= beats_before) @(posedge env.vif.fe_clk);
          env.apb.write(REG_NEXT_EXP, new_value);
        end
        wait_first_feedback(feedback_before);
        env.apb.read(REG_STATUS, status);
        rdo_log::check(status[STATUS_OPEN], $sformatf("STATUS %h: no experiment open", status));
        case (phase)
          0:
          rdo_log::check(status[STATUS_MODE:STATUS_BASIS] == new_value[1:0], $sformatf(
                         "NEXT_EXP %h written before the opening, STATUS %h", new_value, status));
          1: begin
            if (status[STATUS_MODE:STATUS_BASIS] == new_value[1:0]) begin
              env.scoreboard.mark_next_exp_early(new_value);
              taken_new++;
            end else begin
              rdo_log::check(status[STATUS_MODE:STATUS_BASIS] == old_value[1:0], $sformatf(
                             "STATUS %h is neither the old %h nor the new %h NEXT_EXP",
                             status,
                             old_value,
                             new_value
                             ));
              taken_old++;
            end
          end
          default: ;
        endcase
        env.wait_round(opening);
        if (phase == 2) begin
          env.apb.write(REG_NEXT_EXP, new_value);
          env.apb.read(REG_STATUS, status);
          rdo_log::check(status[STATUS_MODE:STATUS_BASIS] == old_value[1:0], $sformatf(
                         "NEXT_EXP written after the opening changed STATUS to %h", status));
        end
        for (int round = 0; round < urange(0, 4); round++) env.push(KIND_MEASURE, 0);
        env.push(KIND_DATA, 0);
        env.wait_quiet();
        old_value = new_value;
      end
      rdo_log::check(env.scoreboard.logical_checked == experiments, "logical results missing");
      env.finish($sformatf(
                 "NEXT_EXP in the window taken at once %0d times, next time %0d times",
                 taken_new,
                 taken_old
                 ));
    endtask
  endclass

  // Calibration words of the kind in flight written during readouts. Every codeword differs,
  // so the feedback port shows which entry each result used.
  class test_cal_traffic extends rdo_register_test;
    function new(rdo_env env);
      super.new(env);
    endfunction

    virtual task run();
      int writes;
      env.all_codewords = 1;
      env.feedback_enable_percent = 100;
      env.leak_percent = arg("leak", 10);
      setup(1, 0);
      env.apb.write(REG_CODEWORDS, 32'h0065_4321);
      writes = 0;
      fork
        env.run_experiments(arg("experiments", 8), 4, 12);
        begin
          repeat (arg(
              "writes", 60
          )) begin
            int kind;
            int qubit;
            int word;
            bit [31:0] value;
            env.wait_clk(urange(5, 80));
            kind  = urange(0, 5) == 0 ? 1 : 0;
            qubit = urange(0, qubits_of(kind) - 1);
            word  = urange(0, 3);
            value = $urandom;
            if (word == 3) value[31:29] = 3'b111;
            select_cal(kind, qubit, word);
            env.apb.write(REG_CAL_DATA, value);
            writes++;
          end
        end
      join
      env.wait_quiet();
      env.finish($sformatf(
                 "%0d table writes during traffic, %0d seen by a readout already started",
                 writes,
                 env.scoreboard.free_writes_early
                 ));
    endtask
  endclass

  function automatic rdo_test register_test(string name, rdo_env env);
    case (name)
      "reg_reset": begin
        test_reg_reset test;
        test = new(env);
        return test;
      end
      "reg_strobes": begin
        test_reg_strobes test;
        test = new(env);
        return test;
      end
      "reg_clear": begin
        test_reg_clear test;
        test = new(env);
        return test;
      end
      "reg_pslverr": begin
        test_reg_pslverr test;
        test = new(env);
        return test;
      end
      "irq": begin
        test_irq test;
        test = new(env);
        return test;
      end
      "cal_readback": begin
        test_cal_readback test;
        test = new(env);
        return test;
      end
      "shot_log": begin
        test_shot_log test;
        test = new(env);
        return test;
      end
      "reg_phases": begin
        test_reg_phases test;
        test = new(env);
        return test;
      end
      "cal_traffic": begin
        test_cal_traffic test;
        test = new(env);
        return test;
      end
      "next_exp": begin
        test_next_exp test;
        test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
