// Bring-up, register mirroring, experiment runs and the closing checks of the system testbench
package sys_env_pkg;
  import ufd_rdo_pkg::*;
  import sys_tb_pkg::*;
  import sys_stimulus_pkg::*;
  import sys_scoreboard_pkg::*;
  import sys_drivers_pkg::*;

  localparam longint DRAIN_LIMIT_PS = 400_000_000;
  localparam int CODEWORD_NIBBLES = 6;

  class sys_env;
    virtual sys_tb_if        vif;
    sys_scoreboard           scoreboard;
    sys_apb                  apb;
    sys_source               source;

    int                      seed;
    real                     p;
    real                     q;
    real                     spread;
    real                     leak_probability;
    int                      leak_value;
    bit               [31:0] codewords;
    bit               [31:0] cal_address;

    int                      experiments_run;
    int                      experiments_aborted;
    longint                  rounds_sent;

    function new(virtual sys_tb_if vif, int seed);
      this.vif = vif;
      this.seed = seed;
      scoreboard = new(vif);
      apb = new(vif);
      source = new(vif, scoreboard, apb);
      experiments_run = 0;
      experiments_aborted = 0;
      rounds_sent = 0;
      cal_address = 0;
      read_settings();
    endfunction

    function void read_settings();
      int period_ns;
      int gap;
      if (!$value$plusargs("p=%f", p)) p = 0.003;
      if (!$value$plusargs("q=%f", q)) q = p;
      if (!$value$plusargs("spread=%f", spread)) spread = 0.3;
      if (!$value$plusargs("leak=%f", leak_probability)) leak_probability = 0.001;
      if (!$value$plusargs("leak_value=%d", leak_value)) leak_value = 0;
      if (!$value$plusargs("period_ns=%d", period_ns)) period_ns = 1000;
      if (!$value$plusargs("gap=%d", gap)) gap = 0;
      source.period_ps   = 1000 * longint'(period_ns);
      source.gap_percent = gap;
    endfunction

    // Writes go to the model as the register stores them
    task write_register(bit [7:0] address, bit [31:0] value);
      apb.write(address, value);
      case (address)
        REG_CTRL: rdo_model_set_ctrl(value);
        REG_NEXT_EXP: rdo_model_set_next_exp(value);
        REG_CODEWORDS: rdo_model_set_codewords(value);
        REG_CAL_ADDR: cal_address = value;
        REG_CAL_DATA: begin
          rdo_model_write_cal_word(int'(cal_address[9]), int'(cal_address[8:2]),
                                   int'(cal_address[1:0]), value);
        end
        default: ;
      endcase
    endtask

    task reset_both();
      vif.rst_n = 0;
      vif.fe_rst_n = 0;
      source.idle();
      apb.idle_bus();
      fork
        scoreboard.run();
      join_none
      repeat (8) @(posedge vif.clk);
      #1;
      vif.rst_n = 1;
      @(posedge vif.fe_clk);
      #1;
      vif.fe_rst_n = 1;
      wait_flush();
    endtask

    task wait_flush();
      repeat (4) @(posedge vif.fe_clk);
      while (vif.result_axis_tready !== 1'b1) @(posedge vif.fe_clk);
      repeat (8) @(posedge vif.clk);
    endtask

    task calibrate();
      bit [127:0] words;
      rdo_gen_init(seed, spread, leak_probability);
      for (int kind = 0; kind < 2; kind++) begin
        for (int qubit = 0; qubit < qubits_of(kind); qubit++) begin
          rdo_gen_cal_entry(kind, qubit, words);
          for (int word = 0; word < CAL_WORDS; word++) begin
            write_register(REG_CAL_ADDR, {22'd0, 1'(kind), 7'(qubit), 2'(word)});
            write_register(REG_CAL_DATA, words[32*word+:32]);
          end
        end
      end
    endtask

    // Feedback on, so that the feedback port shows which groups of a cut readout arrived
    task configure();
      write_register(REG_CTRL, {29'd0, 1'b1, 1'(leak_value), 1'b1});
      write_register(REG_CODEWORDS, codewords);
    endtask

    task start();
      codewords = 0;
      for (int nibble = 0; nibble < CODEWORD_NIBBLES; nibble++) begin
        codewords[4*nibble+:4] = 4'(urange(1, 15));
      end
      reset_both();
      calibrate();
      configure();
      sys_log::note($sformatf(
                    "calibrated, p %.4f q %.4f, spread %.2f, leak %.4f, period %0d ns",
                    p,
                    q,
                    spread,
                    leak_probability,
                    source.period_ps / 1000
                    ));
    endtask

    function sys_experiment make_experiment(int rounds, int basis, int mode);
      sys_experiment experiment = new(experiments_run, rounds, basis, mode, p, q, leak_value);
      experiments_run++;
      return experiment;
    endfunction

    // One experiment. A core reset ends it early, even one that comes after its last readout,
    // and the block is set up again afterwards.
    task run_experiment(sys_experiment experiment, output bit aborted);
      bit lost;
      aborted = 0;
      experiment.build();
      write_register(REG_NEXT_EXP, {30'd0, 1'(experiment.mode), 1'(experiment.basis)});
      foreach (experiment.readouts[index]) begin
        if (source.abort || source.resetting) break;
        source.send(experiment.readouts[index], experiment, lost);
        rounds_sent++;
        if (lost) break;
      end
      if (source.abort || source.resetting) begin
        aborted = 1;
        experiments_aborted++;
        recover();
      end
    endtask

    task recover();
      while (source.resetting) @(posedge vif.clk);
      wait_flush();
      source.abort = 0;
      configure();
    endtask

    task drain();
      longint limit = longint'($time) + DRAIN_LIMIT_PS;
      while (!scoreboard.drained()) begin
        if (longint'($time) > limit) begin
          sys_log::fail({"traffic did not drain: ", scoreboard.count_line()});
        end
        @(posedge vif.clk);
      end
      repeat (50) @(posedge vif.clk);
    endtask

    task compare_registers();
      bit [31:0] value;
      foreach (COMPARED_OFFSETS[index]) begin
        apb.read(COMPARED_OFFSETS[index], value);
        sys_log::check(value == rdo_model_register(int'(COMPARED_OFFSETS[index])), $sformatf(
                       "register %h reads %h, model %h",
                       COMPARED_OFFSETS[index],
                       value,
                       rdo_model_register(
                           int'(COMPARED_OFFSETS[index])
                       )
                       ));
      end
      apb.read(REG_LOGICAL, value);
      sys_log::check(value == rdo_model_register(int'(REG_LOGICAL)), $sformatf(
                     "LOGICAL reads %h, model %h", value, rdo_model_register(int'(REG_LOGICAL))));
    endtask

    task finish();
      drain();
      scoreboard.final_check();
      compare_registers();
      sys_log::note(scoreboard.count_line());
      $display("%s (p %.4f, q %.4f)", scoreboard.rate_line(), p, q);
    endtask
  endclass

endpackage
