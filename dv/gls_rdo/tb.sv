// Gate-level testbench of the ufd_rdo_top netlist, started from an unknown state
`timescale 1ns / 1ps

module tb;

  localparam real FE_HALF = 4.0;
  localparam real CORE_HIGH = 7.812;
  localparam real CORE_LOW = 7.813;
  localparam real CORE_PERIOD = CORE_HIGH + CORE_LOW;
  localparam integer FLUSH_CYCLES = 28;
  localparam integer IDLE_CYCLES = 100;
  localparam integer DRAIN_CYCLES = 200;
  localparam integer APB_WAIT_LIMIT = 40;
  localparam integer MAX_ERRORS = 20;

  localparam [7:0] REG_ID = 8'h00;
  localparam [7:0] REG_CTRL = 8'h04;
  localparam [7:0] REG_NEXT_EXP = 8'h08;
  localparam [7:0] REG_CODEWORDS = 8'h0C;
  localparam [7:0] REG_STATUS = 8'h10;
  localparam [7:0] REG_FLAGS = 8'h14;
  localparam [7:0] REG_IRQ_ENABLE = 8'h18;
  localparam [7:0] REG_LOGICAL = 8'h1C;
  localparam [7:0] REG_CAL_ADDR = 8'h20;
  localparam [7:0] REG_CAL_DATA = 8'h24;
  localparam [7:0] REG_FIRST_COUNTER = 8'h40;
  localparam [7:0] REG_LAST_COUNTER = 8'h64;
  localparam [7:0] REG_FRAMING_ERRS = 8'h54;
  localparam [31:0] ID_VALUE = 32'h5546_5201;
  localparam [31:0] CTRL_RESET = 32'h0000_0004;
  localparam [31:0] FLAG_LOGICAL = 32'h0000_0100;
  localparam [31:0] STATUS_IDLE_MASK = 32'h0013_1F09;
  localparam integer CAL_DATA_WAIT_LIMIT = 18;

  localparam integer MAX_CAL = 964;
  localparam integer MAX_EXPERIMENTS = 16;
  localparam integer MAX_BEATS = 4096;

  // Ports
  reg         fe_clk;
  reg         fe_rst_n;
  reg  [63:0] result_axis_tdata;
  reg         result_axis_tvalid;
  wire        result_axis_tready;
  reg         result_axis_tlast;
  reg  [ 2:0] result_axis_tuser;
  reg         clk;
  reg         rst_n;
  wire [31:0] round_axis_tdata;
  wire        round_axis_tvalid;
  reg         round_axis_tready;
  wire        round_axis_tlast;
  wire [ 1:0] round_axis_tuser;
  reg  [31:0] decoder_axis_tdata;
  reg         decoder_axis_tvalid;
  wire        decoder_axis_tready;
  reg         decoder_axis_tlast;
  reg         decoder_axis_tuser;
  wire        feedback_valid;
  wire        feedback_kind;
  wire [ 4:0] feedback_group;
  wire [15:0] feedback_codewords;
  wire [ 3:0] feedback_mask;
  wire        logical_valid;
  wire        logical_outcome;
  wire        logical_raw;
  wire        logical_basis;
  wire        logical_ok;
  wire [15:0] logical_experiment;
  wire        dec_rst_n;
  reg         psel;
  reg         penable;
  reg         pwrite;
  reg  [ 7:0] paddr;
  reg  [31:0] pwdata;
  reg  [ 3:0] pstrb;
  reg  [ 2:0] pprot;
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire        irq;

  ufd_rdo_top dut (
    .fe_clk             (fe_clk),
    .fe_rst_n           (fe_rst_n),
    .result_axis_tdata  (result_axis_tdata),
    .result_axis_tvalid (result_axis_tvalid),
    .result_axis_tready (result_axis_tready),
    .result_axis_tlast  (result_axis_tlast),
    .result_axis_tuser  (result_axis_tuser),
    .clk                (clk),
    .rst_n              (rst_n),
    .round_axis_tdata   (round_axis_tdata),
    .round_axis_tvalid  (round_axis_tvalid),
    .round_axis_tready  (round_axis_tready),
    .round_axis_tlast   (round_axis_tlast),
    .round_axis_tuser   (round_axis_tuser),
    .decoder_axis_tdata (decoder_axis_tdata),
    .decoder_axis_tvalid(decoder_axis_tvalid),
    .decoder_axis_tready(decoder_axis_tready),
    .decoder_axis_tlast (decoder_axis_tlast),
    .decoder_axis_tuser (decoder_axis_tuser),
    .feedback_valid     (feedback_valid),
    .feedback_kind      (feedback_kind),
    .feedback_group     (feedback_group),
    .feedback_codewords (feedback_codewords),
    .feedback_mask      (feedback_mask),
    .logical_valid      (logical_valid),
    .logical_outcome    (logical_outcome),
    .logical_raw        (logical_raw),
    .logical_basis      (logical_basis),
    .logical_ok         (logical_ok),
    .logical_experiment (logical_experiment),
    .dec_rst_n          (dec_rst_n),
    .psel               (psel),
    .penable            (penable),
    .pwrite             (pwrite),
    .paddr              (paddr),
    .pwdata             (pwdata),
    .pstrb              (pstrb),
    .pprot              (pprot),
    .prdata             (prdata),
    .pready             (pready),
    .pslverr            (pslverr),
    .irq                (irq)
  );

  // Run settings
  integer  core_low;
  integer  fe_low;
  integer  together;
  integer  phase_ps;
  integer  traffic;
  integer  timeout_cycles;
  string   folder;

  // R and F are the first edges that sample a reset low, H and G the first that sample it high
  integer  core_edge = 0;
  integer  fe_edge = 0;
  integer  core_high_edge = 0;
  integer  fe_high_edge = 0;
  realtime core_plus_one_time = -1.0;
  realtime fe_plus_one_time = -1.0;
  realtime flush_deadline = -1.0;
  realtime last_unknown_time = -1.0;
  realtime rise_time = -1.0;
  realtime ready_rise_time = -1.0;
  reg      idle_expected = 1'b0;
  reg      payload_unknown_seen = 1'b0;
  integer  errors = 0;

  // Stream positions, and how far each source may run
  integer  result_index = 0;
  integer  result_limit = 0;
  integer  decoder_index = 0;
  integer  decoder_limit = 0;
  integer  feedback_index = 0;
  integer  round_index = 0;
  integer  logical_index = 0;
  integer  fe_cycle = 0;
  integer  core_cycle = 0;

  task automatic count_error;
    begin
      errors = errors + 1;
      if (errors >= MAX_ERRORS) finish_test();
    end
  endtask

  task automatic fail(input string message);
    begin
      $display("ERROR at %0.3f ns: %0s", $realtime, message);
      count_error();
    end
  endtask

  // Clocks, with the rise time stored before the edge so that every process it wakes sees it
  initial begin
    fe_clk = 1'b0;
    forever begin
      #(FE_HALF);
      if (!fe_clk) rise_time = $realtime;
      fe_clk = ~fe_clk;
    end
  end

  initial begin
    clk = 1'b0;
    if (!$value$plusargs("phase_ps=%d", phase_ps)) phase_ps = 2718;
    #(phase_ps / 1000.0);
    forever begin
      rise_time = $realtime;
      clk = 1'b1;
      #(CORE_HIGH);
      clk = 1'b0;
      #(CORE_LOW);
    end
  end

  // Resets, low from time 0 and released 1 ns after an edge of their own clock
  initial begin
    rst_n = 1'b0;
    fe_rst_n = 1'b0;
    wait (core_edge >= core_low && fe_edge >= fe_low);
    if (together) begin
      #1;
      rst_n = 1'b1;
      fe_rst_n = 1'b1;
    end
  end

  initial begin
    wait (core_edge >= core_low);
    if (!together) begin
      #1;
      rst_n = 1'b1;
    end
  end

  initial begin
    wait (fe_edge >= fe_low);
    if (!together) begin
      #1;
      fe_rst_n = 1'b1;
    end
  end

  // Edge bookkeeping, and the flush deadline counted from the later of edges G + 1 and H + 1
  task automatic arm_flush_deadline();
    if (core_plus_one_time >= 0.0 && fe_plus_one_time >= 0.0 && flush_deadline < 0.0) begin
      flush_deadline = (core_plus_one_time > fe_plus_one_time ? core_plus_one_time : fe_plus_one_time)
          + FLUSH_CYCLES * CORE_PERIOD;
    end
  endtask

  always @(posedge clk) begin
    core_edge = core_edge + 1;
    if (core_high_edge == 0 && rst_n) core_high_edge = core_edge;
    if (core_high_edge != 0 && core_edge == core_high_edge + 1) core_plus_one_time = $realtime;
    arm_flush_deadline();
    check_core_edge();
  end

  always @(posedge fe_clk) begin
    fe_edge = fe_edge + 1;
    if (fe_high_edge == 0 && fe_rst_n) fe_high_edge = fe_edge;
    if (fe_high_edge != 0 && fe_edge == fe_high_edge + 1) fe_plus_one_time = $realtime;
    arm_flush_deadline();
    check_fe_edge();
  end

  function automatic bit past_deadline();
    return flush_deadline >= 0.0 && $realtime >= flush_deadline;
  endfunction

  // Control outputs at every edge of either clock. Flop outputs move 0.1 ns after their edge,
  // so at an edge we see what the previous cycle left.
  task automatic check_control_known(input string clock_name);
    begin
      if ((^{result_axis_tready, round_axis_tvalid, round_axis_tlast, decoder_axis_tready,
             feedback_valid, logical_valid, pready, pslverr, irq, dec_rst_n}) === 1'bx) begin
        last_unknown_time = $realtime;
        if (past_deadline()) begin
          if (result_axis_tready === 1'bx) fail({"result_axis_tready unknown at ", clock_name, " edge"});
          if (round_axis_tvalid === 1'bx) fail({"round_axis_tvalid unknown at ", clock_name, " edge"});
          if (round_axis_tlast === 1'bx) fail({"round_axis_tlast unknown at ", clock_name, " edge"});
          if (decoder_axis_tready === 1'bx) fail({"decoder_axis_tready unknown at ", clock_name, " edge"});
          if (feedback_valid === 1'bx) fail({"feedback_valid unknown at ", clock_name, " edge"});
          if (logical_valid === 1'bx) fail({"logical_valid unknown at ", clock_name, " edge"});
          if (pready === 1'bx) fail({"pready unknown at ", clock_name, " edge"});
          if (pslverr === 1'bx) fail({"pslverr unknown at ", clock_name, " edge"});
          if (irq === 1'bx) fail({"irq unknown at ", clock_name, " edge"});
          if (dec_rst_n === 1'bx) fail({"dec_rst_n unknown at ", clock_name, " edge"});
        end
      end
      if (past_deadline() && !payload_unknown_seen &&
          (^{feedback_kind, logical_outcome, logical_raw, logical_basis, logical_ok}) === 1'bx) begin
        payload_unknown_seen = 1'b1;
        $display("note at %0.3f ns: a one-bit payload output is unknown with its valid low: feedback_kind %b logical_outcome %b logical_raw %b logical_basis %b logical_ok %b",
                 $realtime, feedback_kind, logical_outcome, logical_raw, logical_basis, logical_ok);
      end
    end
  endtask

  task automatic check_fe_edge;
    begin
      check_control_known("fe_clk");

      // TREADY is low from edge F + 1 until both resets have ended
      if (fe_edge >= 2 && (fe_high_edge == 0 || fe_edge <= fe_high_edge + 1 || core_high_edge == 0) &&
          result_axis_tready !== 1'b0) begin
        fail($sformatf("result_axis_tready %b at fe_clk edge %0d, before both resets ended", result_axis_tready,
                       fe_edge));
      end
      // One flush at power-up, so TREADY rises once and stays high until traffic starts
      if (ready_rise_time < 0.0 && result_axis_tready === 1'b1) ready_rise_time = $realtime;
      else if (ready_rise_time >= 0.0 && result_limit == 0 && result_axis_tready !== 1'b1) begin
        fail($sformatf("result_axis_tready %b after it rose at %0.3f ns", result_axis_tready, ready_rise_time));
      end
      if (idle_expected && result_axis_tready !== 1'b1) begin
        fail($sformatf("result_axis_tready %b after the flush, with the FIFO empty", result_axis_tready));
      end
    end
  endtask

  task automatic check_core_edge;
    begin
      check_control_known("clk");

      // The handshakes stay quiet from edge R to edge H + 1, and dec_rst_n is the reset register
      if (core_high_edge == 0 || core_edge <= core_high_edge + 1) begin
        if (core_edge >= 2 && ({round_axis_tvalid, decoder_axis_tready, feedback_valid, logical_valid,
                                pready, pslverr, irq} !== 7'd0 || prdata !== 32'd0)) begin
          fail($sformatf("core handshake not quiet in reset at clk edge %0d: round_axis_tvalid %b decoder_axis_tready %b feedback_valid %b logical_valid %b pready %b pslverr %b irq %b prdata %h",
                         core_edge, round_axis_tvalid, decoder_axis_tready, feedback_valid, logical_valid,
                         pready, pslverr, irq, prdata));
        end
      end
      if (core_edge >= 2 && (core_high_edge == 0 || core_edge <= core_high_edge) && dec_rst_n !== 1'b0) begin
        fail($sformatf("dec_rst_n %b at clk edge %0d, in reset", dec_rst_n, core_edge));
      end
      if (core_high_edge != 0 && core_edge > core_high_edge && dec_rst_n !== 1'b1) begin
        fail($sformatf("dec_rst_n %b at clk edge %0d, after reset", dec_rst_n, core_edge));
      end

      if (idle_expected && ({round_axis_tvalid, feedback_valid, logical_valid, irq} !== 4'd0 ||
                            decoder_axis_tready !== 1'b1)) begin
        fail($sformatf("outputs not idle after the flush: round_axis_tvalid %b feedback_valid %b logical_valid %b irq %b decoder_axis_tready %b",
                       round_axis_tvalid, feedback_valid, logical_valid, irq, decoder_axis_tready));
      end

      // APB response only in an access phase, and PRDATA 0 in a write
      if (core_high_edge != 0 && core_edge > core_high_edge + 1) begin
        if (!(psel && penable) && (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== 32'd0)) begin
          fail($sformatf("APB response outside an access phase: pready %b pslverr %b prdata %h", pready, pslverr,
                         prdata));
        end else if (psel && penable && pwrite && prdata !== 32'd0) begin
          fail($sformatf("prdata %h in the access phase of a write", prdata));
        end
      end
    end
  endtask

  // Flop outputs must move after their edge, never with it
  task automatic early_output(input string pin);
    fail({pin, " changed with a clock edge"});
  endtask

`include "flop_delay.vh"
`include "unknown_flops.vh"

  // APB master, driving 1 ns after the edge
  task automatic apb_access(input is_write, input [7:0] address, input [31:0] data, input [3:0] strobe,
                            output [31:0] result, output integer waited);
    begin
      @(posedge clk);
      #1;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = is_write;
      paddr = address;
      pwdata = is_write ? data : $urandom;
      pstrb = is_write ? strobe : 4'h0;
      @(posedge clk);
      #1;
      penable = 1'b1;
      waited = 0;
      @(posedge clk);
      while (pready !== 1'b1 && waited < APB_WAIT_LIMIT) begin
        @(posedge clk);
        waited = waited + 1;
      end
      if (pready !== 1'b1) fail($sformatf("PREADY never rose for %s of %h", is_write ? "a write" : "a read", address));
      if (pslverr !== 1'b0) fail($sformatf("PSLVERR %b on an access to %h", pslverr, address));
      result = prdata;
      #1;
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = $urandom;
      pwdata = $urandom;
    end
  endtask

  task automatic write_register(input [7:0] address, input [31:0] data, input [3:0] strobe,
                                input integer wait_limit);
    reg     [31:0] ignored;
    integer        waited;
    begin
      apb_access(1'b1, address, data, strobe, ignored, waited);
      if (waited > wait_limit) fail($sformatf("write to %h took %0d wait states", address, waited));
    end
  endtask

  task automatic expect_register(input [7:0] address, input [31:0] mask, input [31:0] expected,
                                 input integer wait_limit);
    reg     [31:0] value;
    integer        waited;
    begin
      apb_access(1'b0, address, 32'd0, 4'h0, value, waited);
      if (waited > wait_limit) fail($sformatf("read of %h took %0d wait states", address, waited));
      if ((^value) === 1'bx || (value & mask) !== expected) begin
        fail($sformatf("register %h reads %h, expected %h under mask %h", address, value, expected, mask));
      end
    end
  endtask

  // Vectors
  reg     [43:0] cal_writes     [0:MAX_CAL-1];
  reg     [43:0] cal_reads      [0:15];
  reg     [31:0] plan           [0:4*MAX_EXPERIMENTS-1];
  reg     [67:0] result_beats   [0:MAX_BEATS-1];
  reg     [35:0] decoder_beats  [0:MAX_BEATS-1];
  reg     [27:0] feedback_beats [0:MAX_BEATS-1];
  reg     [35:0] round_beats    [0:MAX_BEATS-1];
  reg     [19:0] logical_results[0:MAX_EXPERIMENTS-1];
  reg     [39:0] final_registers[0:31];
  reg     [31:0] counts         [0:10];
  integer        experiments;
  integer        cal_count;
  integer        cal_read_count;
  integer        result_count;
  integer        decoder_count;
  integer        feedback_count;
  integer        round_count;
  integer        logical_count;
  integer        register_count;

  // Results source, idle one fe_clk cycle in seven
  always @(posedge fe_clk) begin
    if (result_axis_tvalid && result_axis_tready) result_index = result_index + 1;
    #1;
    fe_cycle = fe_cycle + 1;
    if (result_index < result_limit && fe_cycle % 7 != 3) begin
      result_axis_tvalid = 1'b1;
      {result_axis_tuser, result_axis_tlast, result_axis_tdata} = result_beats[result_index];
    end else begin
      result_axis_tvalid = 1'b0;
      result_axis_tdata = {$urandom, $urandom};
      result_axis_tlast = $urandom;
      result_axis_tuser = $urandom;
    end
  end

  // Decoder source, and a round sink that stalls one cycle in five once traffic runs
  always @(posedge clk) begin
    if (decoder_axis_tvalid && decoder_axis_tready) decoder_index = decoder_index + 1;
    #1;
    core_cycle = core_cycle + 1;
    if (decoder_index < decoder_limit) begin
      decoder_axis_tvalid = 1'b1;
      {decoder_axis_tuser, decoder_axis_tlast, decoder_axis_tdata} = decoder_beats[decoder_index][33:0];
    end else begin
      decoder_axis_tvalid = 1'b0;
      decoder_axis_tdata = $urandom;
      decoder_axis_tlast = $urandom;
      decoder_axis_tuser = $urandom;
    end
    round_axis_tready = !(traffic && result_limit > 0 && core_cycle % 5 == 2);
  end

  // Outputs against the model
  always @(posedge clk) begin
    if (round_axis_tvalid === 1'b1 && round_axis_tready) begin
      if (round_index >= round_count) begin
        fail($sformatf("unexpected round beat %h tuser %b tlast %b", round_axis_tdata, round_axis_tuser,
                       round_axis_tlast));
      end else if ({round_axis_tuser, round_axis_tlast, round_axis_tdata} !== round_beats[round_index][34:0]) begin
        fail($sformatf("round beat %0d is %h tuser %b tlast %b, expected %h tuser %b tlast %b", round_index,
                       round_axis_tdata, round_axis_tuser, round_axis_tlast, round_beats[round_index][31:0],
                       round_beats[round_index][34:33], round_beats[round_index][32]));
      end
      round_index = round_index + 1;
    end
    if (feedback_valid === 1'b1) begin
      if (feedback_index >= feedback_count) begin
        fail($sformatf("unexpected feedback beat kind %b group %0d codewords %h mask %b", feedback_kind,
                       feedback_group, feedback_codewords, feedback_mask));
      end else if ({feedback_kind, feedback_group, feedback_codewords, feedback_mask} !==
                   feedback_beats[feedback_index][25:0]) begin
        fail($sformatf("feedback beat %0d is kind %b group %0d codewords %h mask %b, expected kind %b group %0d codewords %h mask %b",
                       feedback_index, feedback_kind, feedback_group, feedback_codewords, feedback_mask,
                       feedback_beats[feedback_index][25], feedback_beats[feedback_index][24:20],
                       feedback_beats[feedback_index][19:4], feedback_beats[feedback_index][3:0]));
      end
      feedback_index = feedback_index + 1;
    end
    if (logical_valid === 1'b1) begin
      if (logical_index >= logical_count) begin
        fail("unexpected logical result");
      end else if ({logical_experiment, logical_ok, logical_basis, logical_raw, logical_outcome} !==
                   logical_results[logical_index]) begin
        fail($sformatf("logical result %0d is experiment %0d ok %b basis %b raw %b outcome %b, expected %h",
                       logical_index, logical_experiment, logical_ok, logical_basis, logical_raw,
                       logical_outcome, logical_results[logical_index]));
      end
      logical_index = logical_index + 1;
    end
  end

  task automatic finish_test;
    begin
      $display("summary: %0d of %0d result beats, %0d of %0d feedback beats, %0d of %0d round beats, %0d of %0d logical results, %0d errors",
               result_index, traffic ? result_count : 0, feedback_index, traffic ? feedback_count : 0,
               round_index, traffic ? round_count : 0, logical_index, traffic ? logical_count : 0, errors);
      if (errors == 0) $display("GLS PASSED");
      else $display("GLS FAILED");
      $finish;
    end
  endtask

  task automatic wait_core_cycles(input integer cycles, output bit timed_out);
    begin
      repeat (cycles) @(posedge clk);
      timed_out = core_cycle >= timeout_cycles;
    end
  endtask

  // Release check
  task automatic release_check;
    integer unknown_flops;
    begin
      wait (flush_deadline >= 0.0);
      while ($realtime < flush_deadline) @(posedge clk);
      idle_expected = 1'b1;
      $display("rst_n sampled low at clk edges 1 to %0d, fe_rst_n at fe_clk edges 1 to %0d, flush deadline %0.3f ns",
               core_high_edge - 1, fe_high_edge - 1, flush_deadline);
      $display("result_axis_tready first seen high at the fe_clk edge at %0.3f ns", ready_rise_time);
      if (last_unknown_time < 0.0) $display("control outputs known at every edge");
      else $display("control outputs last unknown at %0.3f ns", last_unknown_time);
      report_unknown_flops("unknown_flops.txt", unknown_flops);

      expect_register(REG_ID, 32'hFFFF_FFFF, ID_VALUE, 0);
      expect_register(REG_STATUS, 32'hFFFF_FFFF, 32'd0, 0);
      expect_register(REG_FLAGS, 32'hFFFF_FFFF, 32'd0, 0);
      expect_register(REG_FRAMING_ERRS, 32'hFFFF_FFFF, 32'd0, 0);
      expect_register(REG_CTRL, 32'hFFFF_FFFF, CTRL_RESET, 0);
      expect_register(REG_NEXT_EXP, 32'hFFFF_FFFF, 32'd0, 0);
      expect_register(REG_CODEWORDS, 32'hFFFF_FFFF, 32'd0, 0);
      expect_register(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 32'd0, 0);
      expect_register(REG_LOGICAL, 32'hFFFF_FFFF, 32'd0, 0);
      for (int address = REG_FIRST_COUNTER; address <= REG_LAST_COUNTER; address += 4) begin
        expect_register(8'(address), 32'hFFFF_FFFF, 32'd0, 0);
      end
      repeat (IDLE_CYCLES) @(posedge clk);
      idle_expected = 1'b0;
      if (!payload_unknown_seen) $display("one-bit payload outputs known at every edge after the deadline");
      $display("release check: %0d errors after %0.3f ns", errors, $realtime);
    end
  endtask

  // Calibration, then each experiment once the previous one's rounds are out
  task automatic traffic_test;
    integer rounds_before;
    bit     timed_out;
    begin
      write_register(REG_IRQ_ENABLE, FLAG_LOGICAL, 4'hF, 0);
      write_register(REG_CTRL, counts[9], 4'hF, 0);
      write_register(REG_CODEWORDS, counts[10], 4'hF, 0);
      expect_register(REG_CTRL, 32'hFFFF_FFFF, counts[9], 0);
      expect_register(REG_CODEWORDS, 32'hFFFF_FFFF, counts[10], 0);

      for (int word = 0; word < cal_count; word++) begin
        write_register(REG_CAL_ADDR, {22'd0, cal_writes[word][41:32]}, 4'hF, 0);
        write_register(REG_CAL_DATA, cal_writes[word][31:0], 4'hF, CAL_DATA_WAIT_LIMIT);
      end
      for (int read = 0; read < cal_read_count; read++) begin
        write_register(REG_CAL_ADDR, {22'd0, cal_reads[read][41:32]}, 4'hF, 0);
        expect_register(REG_CAL_DATA, 32'hFFFF_FFFF, cal_reads[read][31:0], CAL_DATA_WAIT_LIMIT);
      end
      $display("calibration: %0d words written and %0d read back by %0.3f ns", cal_count, cal_read_count,
               $realtime);

      rounds_before = 0;
      for (int number = 0; number < experiments; number++) begin
        write_register(REG_NEXT_EXP, plan[4*number], 4'hF, 0);
        result_limit = result_limit + plan[4*number+1];
        rounds_before = rounds_before + 4 * plan[4*number+3];
        timed_out = 0;
        while (round_index < rounds_before && !timed_out) wait_core_cycles(1, timed_out);
        decoder_limit = decoder_limit + plan[4*number+2];
        if (timed_out) begin
          fail($sformatf("time-out in experiment %0d", number));
          finish_test();
        end
      end
      timed_out = 0;
      while (logical_index < logical_count && !timed_out) wait_core_cycles(1, timed_out);
      if (timed_out) fail("time-out before the last logical result");
      repeat (DRAIN_CYCLES) @(posedge clk);

      if (result_index != result_count) fail($sformatf("%0d of %0d result beats taken", result_index, result_count));
      if (decoder_index != decoder_count) fail($sformatf("%0d of %0d decoder beats taken", decoder_index, decoder_count));
      if (feedback_index != feedback_count) fail($sformatf("%0d of %0d feedback beats", feedback_index, feedback_count));
      if (round_index != round_count) fail($sformatf("%0d of %0d round beats", round_index, round_count));
      if (logical_index != logical_count) fail($sformatf("%0d of %0d logical results", logical_index, logical_count));
      if (irq !== 1'b1) fail($sformatf("irq %b with the logical flag set and enabled", irq));

      // Basis and mode keep the closed experiment's values
      expect_register(REG_STATUS, STATUS_IDLE_MASK, 32'd0, 0);
      for (int index = 0; index < register_count; index++) begin
        expect_register(final_registers[index][39:32], 32'hFFFF_FFFF, final_registers[index][31:0], 0);
      end
      write_register(REG_FLAGS, FLAG_LOGICAL, 4'b0010, 0);
      expect_register(REG_FLAGS, 32'hFFFF_FFFF, 32'd0, 0);
      repeat (2) @(posedge clk);
      if (irq !== 1'b0) fail($sformatf("irq %b after the logical flag was cleared", irq));
      $display("traffic test: %0d errors after %0.3f ns", errors, $realtime);
    end
  endtask

  initial begin
    if (!$value$plusargs("core_low=%d", core_low)) core_low = 1;
    if (!$value$plusargs("fe_low=%d", fe_low)) fe_low = 1;
    if (!$value$plusargs("together=%d", together)) together = 1;
    if (!$value$plusargs("phase_ps=%d", phase_ps)) phase_ps = 2718;
    if (!$value$plusargs("traffic=%d", traffic)) traffic = 0;
    if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 40000;
    if (!$value$plusargs("vectors=%s", folder)) folder = ".";

    // Inputs are known from time 0, while every flop and memory word of the netlist starts unknown
    result_axis_tvalid = 1'b0;
    result_axis_tdata = 64'd0;
    result_axis_tlast = 1'b0;
    result_axis_tuser = 3'd0;
    round_axis_tready = 1'b1;
    decoder_axis_tvalid = 1'b0;
    decoder_axis_tdata = 32'd0;
    decoder_axis_tlast = 1'b0;
    decoder_axis_tuser = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 8'd0;
    pwdata = 32'd0;
    pstrb = 4'd0;
    pprot = 3'd0;

    annotate_flops(folder);
    $display("%0d flops with a clock-to-output delay, %0d SRAM macros", DELAYED_FLOPS, SRAM_MACROS);
    $display("core_low %0d, fe_low %0d, %0s, clk phase %0d ps, traffic %0d", core_low, fe_low,
             together ? "released together" : "released apart", phase_ps, traffic);

    if (traffic) begin
      $readmemh({folder, "/counts.memh"}, counts);
      experiments = counts[0];
      cal_count = counts[1];
      cal_read_count = counts[2];
      result_count = counts[3];
      decoder_count = counts[4];
      feedback_count = counts[5];
      round_count = counts[6];
      logical_count = counts[7];
      register_count = counts[8];
      if ((^counts[0]) === 1'bx || experiments < 1 || experiments > MAX_EXPERIMENTS || cal_count != MAX_CAL ||
          result_count > MAX_BEATS || decoder_count > MAX_BEATS || feedback_count > MAX_BEATS ||
          round_count > MAX_BEATS || register_count > 32 || cal_read_count > 16 || logical_count != experiments) begin
        fail("vector files missing or malformed");
        finish_test();
      end
      $readmemh({folder, "/cal.memh"}, cal_writes, 0, cal_count - 1);
      $readmemh({folder, "/cal_reads.memh"}, cal_reads, 0, cal_read_count - 1);
      $readmemh({folder, "/experiments.memh"}, plan, 0, 4 * experiments - 1);
      $readmemh({folder, "/beats.memh"}, result_beats, 0, result_count - 1);
      $readmemh({folder, "/decoder.memh"}, decoder_beats, 0, decoder_count - 1);
      $readmemh({folder, "/feedback.memh"}, feedback_beats, 0, feedback_count - 1);
      $readmemh({folder, "/rounds.memh"}, round_beats, 0, round_count - 1);
      $readmemh({folder, "/logical.memh"}, logical_results, 0, logical_count - 1);
      $readmemh({folder, "/registers.memh"}, final_registers, 0, register_count - 1);
    end else begin
      round_count = 0;
      feedback_count = 0;
      logical_count = 0;
    end

    release_check();
    if (traffic) traffic_test();
    finish_test();
  end

endmodule
