// APB master and results stream source of the system testbench
package sys_drivers_pkg;
  import ufd_rdo_pkg::*;
  import sys_tb_pkg::*;
  import sys_stimulus_pkg::*;
  import sys_scoreboard_pkg::*;

  localparam int APB_WAIT_LIMIT = 24;
  localparam int CUT_PAUSE_FE_CYCLES = 200;
  localparam int CUT_SETTLE_CYCLES = 100;

  class sys_apb;
    virtual sys_tb_if vif;
    bit               locked;
    longint           accesses;

    function new(virtual sys_tb_if vif);
      this.vif = vif;
      locked   = 0;
      accesses = 0;
    endfunction

    function void idle_bus();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = 8'($urandom);
      vif.pwdata = $urandom;
      vif.pstrb = 4'($urandom);
      vif.pprot = 3'($urandom);
    endfunction

    task lock();
      while (locked) @(posedge vif.clk);
      locked = 1;
    endtask

    function void unlock();
      locked = 0;
    endfunction

    task access (bit is_write, bit [7:0] address, bit [31:0] data, output bit [31:0] read_data);
      int waits = 0;
      lock();
      @(posedge vif.clk);
      #1;
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = is_write;
      vif.paddr = address;
      vif.pwdata = is_write ? data : $urandom;
      vif.pstrb = is_write ? 4'hF : 4'h0;
      vif.pprot = 3'($urandom);
      @(posedge vif.clk);
      #1;
      vif.penable = 1;
      forever begin
        @(posedge vif.clk);
        if (vif.pready) break;
        waits++;
        if (waits > APB_WAIT_LIMIT) begin
          sys_log::fail($sformatf("APB access to %h: PREADY low for %0d cycles", address, waits));
        end
      end
      read_data = vif.prdata;
      if (vif.pslverr) sys_log::fail($sformatf("PSLVERR on an access to %h", address));
      accesses++;
      #1;
      idle_bus();
      unlock();
    endtask

    task write(bit [7:0] address, bit [31:0] data);
      bit [31:0] ignored;
      access (1, address, data, ignored);
    endtask

    task read(bit [7:0] address, output bit [31:0] data);
      access (0, address, 0, data);
    endtask
  endclass

  class sys_source;
    virtual sys_tb_if vif;
    sys_scoreboard    scoreboard;
    sys_apb           apb;
    longint           period_ps;
    int               gap_percent;
    longint           next_start_ps;

    // A core reset makes every readout not finished before it lost
    bit               abort;
    longint           abort_time;
    bit               resetting;

    // One front-end cut and one core reset can be armed at a time
    bit               cut_armed;
    int               cut_experiment;
    int               cut_round;
    int               cut_beat;
    int               cut_cycles;
    bit               cut_pause;
    bit               reset_armed;
    int               reset_experiment;
    int               reset_round;
    int               reset_beat;
    int               reset_cycles;

    longint           beats_sent;
    longint           readouts_sent;
    longint           cuts_done;
    longint           resets_done;

    function new(virtual sys_tb_if vif, sys_scoreboard scoreboard, sys_apb apb);
      this.vif = vif;
      this.scoreboard = scoreboard;
      this.apb = apb;
      period_ps = 1000000;
      gap_percent = 0;
      next_start_ps = 0;
      abort = 0;
      abort_time = 0;
      resetting = 0;
      cut_armed = 0;
      reset_armed = 0;
      beats_sent = 0;
      readouts_sent = 0;
      cuts_done = 0;
      resets_done = 0;
    endfunction

    function void idle();
      vif.result_axis_tvalid = 0;
      vif.result_axis_tdata  = {$urandom, $urandom};
      vif.result_axis_tlast  = 1'($urandom);
      vif.result_axis_tuser  = 3'($urandom);
    endfunction

    function void drive_beat(sys_readout readout, int beat, bit start);
      vif.result_axis_tdata  = readout.beat_data(beat);
      vif.result_axis_tvalid = 1;
      vif.result_axis_tlast  = beat == readout.beats() - 1;
      if (start) vif.result_axis_tuser = {readout.first, 1'(readout.kind), 1'b1};
      else vif.result_axis_tuser = {2'($urandom), 1'b0};
    endfunction

    task handshake(output longint accept_time);
      do @(posedge vif.fe_clk); while (vif.result_axis_tready !== 1'b1);
      accept_time = longint'($time);
      beats_sent++;
      #1;
    endtask

    // Readouts start one period apart, or at once when the last one ran late
    task wait_start();
      @(posedge vif.fe_clk);
      #1;
      while (longint'($time) < next_start_ps) begin
        @(posedge vif.fe_clk);
        #1;
      end
      next_start_ps = longint'($time) + period_ps;
    endtask

    task gap();
      while (gap_percent > 0 && chance(
          gap_percent
      )) begin
        vif.result_axis_tvalid = 0;
        @(posedge vif.fe_clk);
        #1;
      end
    endtask

    function bit cut_due(sys_readout readout, int beat);
      return cut_armed && readout.experiment == cut_experiment && readout.round == cut_round &&
          beat == cut_beat;
    endfunction

    function bit reset_due(sys_readout readout, int beat);
      return reset_armed && readout.experiment == reset_experiment &&
          readout.round == reset_round && beat == reset_beat;
    endfunction

    // One readout; lost when a core reset came before its last beat
    task send(sys_readout readout, sys_experiment experiment, output bit lost);
      longint accept_time = 0;
      wait_start();
      scoreboard.quiet = 0;
      readouts_sent++;
      lost = 0;
      for (int beat = 0; beat < readout.beats(); beat++) begin
        if (cut_due(readout, beat)) begin
          cut(readout, experiment, beat);
          return;
        end
        if (reset_due(readout, beat)) begin
          reset_armed = 0;
          resetting   = 1;
          fork
            core_reset(reset_cycles);
          join_none
        end
        if (beat > 0) gap();
        drive_beat(readout, beat, beat == 0);
        handshake(accept_time);
      end
      idle();
      lost = abort && abort_time <= accept_time;
      if (!lost) scoreboard.feed_readout(readout, experiment, readout.results, 0);
    endtask

    // Front-end reset in mid-readout. The source stops in the cycle of the reset, so the beats
    // accepted are exactly those sent before it.
    task cut(sys_readout readout, sys_experiment experiment, int beat);
      int groups;
      longint accept_time;
      cut_armed = 0;
      scoreboard.hold = 1;
      idle();
      if (cut_pause) begin
        repeat (CUT_PAUSE_FE_CYCLES) @(posedge vif.fe_clk);
        #1;
      end
      vif.fe_rst_n = 0;
      repeat (cut_cycles) @(posedge vif.fe_clk);
      #1;
      vif.fe_rst_n = 1;

      // Flush, then time for the core to close the readout and feed back its last group
      repeat (3) @(posedge vif.fe_clk);
      while (vif.result_axis_tready !== 1'b1) @(posedge vif.fe_clk);
      repeat (CUT_SETTLE_CYCLES) @(posedge vif.clk);
      #1;
      groups = scoreboard.resolve_cut(readout, experiment, beat);
      if (cut_pause && beat % 2 == 0) begin
        sys_log::check(
            groups == beat / 2, $sformatf(
            "readout cut after a pause at beat %0d: %0d groups reached the core", beat, groups));
      end
      experiment.clean = 0;
      experiment.after_cut(readout.round);
      cuts_done++;
      sys_log::note($sformatf(
                    "front-end reset of %0d cycles at beat %0d of %s readout %0d: %0d groups used",
                    cut_cycles,
                    beat,
                    experiment.describe(),
                    readout.round,
                    groups
                    ));

      // The rest of the readout, which the receiver drops without an error
      for (int rest = beat; rest < readout.beats(); rest++) begin
        drive_beat(readout, rest, 0);
        handshake(accept_time);
      end
      idle();
    endtask

    // Core reset, kept off the APB bus, while the readout in flight goes on
    task core_reset(int cycles);
      apb.lock();
      @(posedge vif.clk);
      #1;
      resetting = 1;
      abort = 1;
      abort_time = longint'($time);
      vif.rst_n = 0;
      repeat (cycles) @(posedge vif.clk);
      #1;
      vif.rst_n = 1;
      repeat (3) @(posedge vif.clk);
      #1;
      resets_done++;
      sys_log::note($sformatf("core reset of %0d cycles done", cycles));
      apb.unlock();
      resetting = 0;
    endtask
  endclass

endpackage
