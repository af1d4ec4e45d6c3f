// Gate-level testbench of the netlist of ufd_top: one experiment against the reference model
`timescale 1ns / 1ps

module tb;

  localparam real CLOCK_PERIOD = 15.625;
  // Cycle k follows rising edge k. The block registers rst_n, so rst_n sampled low at edges 1 to
  // RESET_CYCLES resets its units at edges 2 to LAST_RESET_EDGE, and the ports open in cycle
  // LAST_RESET_EDGE.
  localparam integer RESET_CYCLES = 8;
  localparam integer LAST_RESET_EDGE = RESET_CYCLES + 1;
  localparam integer MAX_BEATS = 65536;
  localparam integer DRAIN_CYCLES = 200;

  localparam [7:0] REG_ID = 8'h00;
  localparam [7:0] REG_CTRL = 8'h04;
  localparam [7:0] REG_STATUS = 8'h08;
  localparam [7:0] REG_ERR_FLAGS = 8'h0C;
  localparam [7:0] REG_ROUNDS = 8'h20;
  localparam [7:0] REG_WINDOWS = 8'h24;
  localparam [31:0] ID_VALUE = 32'h5546_0B01;
  localparam [31:0] CTRL_RESET = 32'h0000_012A;

  reg         clk;
  reg         rst_n;
  reg  [31:0] s_axis_tdata;
  reg         s_axis_tvalid;
  wire        s_axis_tready;
  reg         s_axis_tlast;
  reg  [ 1:0] s_axis_tuser;
  wire [31:0] m_axis_tdata;
  wire        m_axis_tvalid;
  reg         m_axis_tready;
  wire        m_axis_tlast;
  wire        m_axis_tuser;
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

  ufd_top dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast (s_axis_tlast),
    .s_axis_tuser (s_axis_tuser),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pprot        (pprot),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .irq          (irq)
  );

  // Vectors from the model
  reg     [34:0] input_beats   [0:MAX_BEATS-1];
  reg     [34:0] expected_beats[0:MAX_BEATS-1];
  reg     [31:0] counts        [0:2];
  integer        input_count;
  integer        expected_count;
  integer        rounds;

  integer        cycle;
  integer        timeout_cycles;
  integer        input_index;
  integer        output_index;
  integer        errors;
  reg            input_fire;
  reg     [31:0] read_data;
  integer        wrong_flops;
  realtime       rise_time = -1.0;

  // The rise time is stored before the edge, so every process woken by the edge sees it
  initial begin
    clk = 1'b0;
    forever begin
      #(CLOCK_PERIOD / 2.0);
      if (!clk) rise_time = $realtime;
      clk = ~clk;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic count_error;
    begin
      errors = errors + 1;
      if (errors >= 10) finish_test();
    end
  endtask

  task automatic fail(input [8*96-1:0] message);
    begin
      $display("ERROR at cycle %0d: %0s", cycle, message);
      count_error();
    end
  endtask

  task automatic finish_test;
    begin
      $display("summary: %0d cycles, %0d of %0d input beats, %0d of %0d output beats, %0d errors",
               cycle, input_index, input_count, output_index, expected_count, errors);
      if (errors == 0) $display("GLS PASSED");
      else $display("GLS FAILED");
      $finish;
    end
  endtask

  // Control outputs, every cycle from the first reset edge on. Inputs change 1 ns after the
  // rising edge and outputs are sampled at the falling edge, so the zero-delay netlist never
  // races the bench.
  always @(negedge clk) begin
    if (cycle >= 1) begin
      if ((^{s_axis_tready, m_axis_tvalid, pready, pslverr, irq}) === 1'bx) begin
        $display("ERROR at cycle %0d: control output unknown: tready %b tvalid %b pready %b pslverr %b irq %b",
                 cycle, s_axis_tready, m_axis_tvalid, pready, pslverr, irq);
        count_error();
      end else if (cycle < LAST_RESET_EDGE && (s_axis_tready || m_axis_tvalid || pready || pslverr || irq)) begin
        fail("control output high during reset");
      end else if (irq) begin
        fail("irq high with every interrupt disabled");
      end
    end
  end

  // APB response outside the access phase, and PRDATA in a write
  always @(negedge clk) begin
    if (cycle >= 1) begin
      if (!(psel && penable) && (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== 32'd0)) begin
        $display("ERROR at cycle %0d: APB response outside an access phase: pready %b pslverr %b prdata %h",
                 cycle, pready, pslverr, prdata);
        count_error();
      end else if (psel && penable && pwrite && prdata !== 32'd0) begin
        $display("ERROR at cycle %0d: prdata %h in the access phase of a write", cycle, prdata);
        count_error();
      end
    end
  end

  // Output stream against the expected beats
  always @(negedge clk) begin
    input_fire <= s_axis_tvalid && s_axis_tready;
    if (cycle >= LAST_RESET_EDGE && m_axis_tvalid && m_axis_tready) begin
      if (output_index >= expected_count) begin
        $display("ERROR at cycle %0d: unexpected output beat %h tuser %b tlast %b", cycle,
                 m_axis_tdata, m_axis_tuser, m_axis_tlast);
        count_error();
      end else if ({m_axis_tuser, m_axis_tlast, m_axis_tdata} !== expected_beats[output_index]) begin
        $display("ERROR at cycle %0d: output beat %0d is %h tuser %b tlast %b, expected %h tuser %b tlast %b",
                 cycle, output_index, m_axis_tdata, m_axis_tuser, m_axis_tlast,
                 expected_beats[output_index][31:0], expected_beats[output_index][33],
                 expected_beats[output_index][32]);
        count_error();
      end
      output_index = output_index + 1;
    end
  end

  // Reset
  always @(posedge clk) begin
    #1;
    rst_n = cycle >= RESET_CYCLES;
  end

  // Input stream, and TREADY low one cycle in four
  always @(posedge clk) begin
    #1;
    if (input_fire) input_index = input_index + 1;
    if (cycle >= LAST_RESET_EDGE && input_index < input_count) begin
      s_axis_tvalid = 1'b1;
      {s_axis_tuser, s_axis_tlast, s_axis_tdata} = input_beats[input_index];
    end else begin
      s_axis_tvalid = 1'b0;
    end
    m_axis_tready = cycle >= LAST_RESET_EDGE && (cycle % 4 != 3);
  end

  // APB: setup phase, access phase, then the expected number of wait states
  task automatic apb_access(input is_write, input [7:0] address, input [31:0] data,
                            input integer wait_states, output [31:0] result);
    integer waited;
    begin
      @(posedge clk);
      #1;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = is_write;
      paddr = address;
      pwdata = is_write ? data : 32'd0;
      pstrb = is_write ? 4'hF : 4'h0;
      @(posedge clk);
      #1;
      penable = 1'b1;
      waited = 0;
      @(negedge clk);
      while (pready !== 1'b1 && waited < 16) begin
        @(negedge clk);
        waited = waited + 1;
      end
      if (pready !== 1'b1) begin
        fail("PREADY never rose");
      end else if (waited != wait_states) begin
        $display("ERROR at cycle %0d: access to %h took %0d wait states, expected %0d", cycle, address,
                 waited, wait_states);
        count_error();
      end
      if (pslverr !== 1'b0) fail("PSLVERR on an access inside the register map");
      result = prdata;
      @(posedge clk);
      #1;
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
    end
  endtask

  task automatic expect_register(input [7:0] address, input [31:0] mask, input [31:0] expected,
                                 input integer wait_states);
    begin
      apb_access(1'b0, address, 32'd0, wait_states, read_data);
      if ((read_data & mask) !== expected) begin
        $display("ERROR at cycle %0d: register %h reads %h, expected %h under mask %h", cycle,
                 address, read_data, expected, mask);
        count_error();
      end
    end
  endtask

  // Flops whose next state under reset is a constant, listed from the netlist at build time. A
  // flop that is still unknown here shows X-pessimism in the reset logic that synthesis built.
  // We check them after the last edge with rst_n low and again after the last reset edge, where
  // the reset register has already taken rst_n high.
`include "reset_flops.vh"

  always @(posedge clk) begin
    #1;
    if (cycle == RESET_CYCLES || cycle == LAST_RESET_EDGE) begin
      check_reset_flops(cycle == LAST_RESET_EDGE, wrong_flops);
      if (wrong_flops == 0) begin
        $display("after edge %0d, %0d flops that reset sets hold their reset values and %0d that register rst_n hold its value",
                 cycle, RESET_FLOPS, RESET_REGISTERS);
      end else begin
        $display("ERROR at cycle %0d: %0d of %0d flops that reset sets or that register rst_n are wrong",
                 cycle, wrong_flops, RESET_FLOPS + RESET_REGISTERS);
        count_error();
      end
    end
  end

  // The clock tree of a placed netlist reaches the flops through different numbers of
  // zero-delay buffers, so a flop clocked early could pass its new state to one clocked late in
  // the same time step. Every flop output is therefore delayed past the edge through SDF, and an
  // output that still moves in the edge's own time step is an error.
  task automatic early_output(input string pin);
    begin
      $display("ERROR at cycle %0d: %0s changed with the clock edge", cycle, pin);
      count_error();
    end
  endtask

`include "flop_delay.vh"

  // Top-level nets of the netlist for the first cycles, to trace an unknown back to its source
  initial begin
    integer dump_cycles;
    if ($value$plusargs("dump_cycles=%d", dump_cycles)) begin
      $dumpfile("gls.vcd");
      $dumpvars(1, dut);
      repeat (dump_cycles) @(posedge clk);
      $dumpoff;
    end
  end

  initial begin
    string folder;
    if (!$value$plusargs("vectors=%s", folder)) folder = ".";
    if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 200000;
    annotate_flops(folder);
    $readmemh({folder, "/counts.memh"}, counts);
    input_count = counts[0];
    expected_count = counts[1];
    rounds = counts[2];

    // Every flop and memory word of the netlist starts unknown
    cycle = 0;
    errors = 0;
    input_index = 0;
    output_index = 0;
    input_fire = 1'b0;
    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = 32'd0;
    s_axis_tlast = 1'b0;
    s_axis_tuser = 2'd0;
    m_axis_tready = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 8'd0;
    pwdata = 32'd0;
    pstrb = 4'd0;
    pprot = 3'd0;
    if ((^input_count) === 1'bx || input_count < 4 || input_count > MAX_BEATS ||
        (^expected_count) === 1'bx || expected_count < 1 || expected_count > MAX_BEATS) begin
      fail("vector files missing or malformed");
      finish_test();
    end
    $readmemh({folder, "/input.memh"}, input_beats, 0, input_count - 1);
    $readmemh({folder, "/expected.memh"}, expected_beats, 0, expected_count - 1);
    $display("%0d rounds, %0d input beats, %0d expected output beats", rounds, input_count,
             expected_count);
    $display("%0d flops with a clock-to-output delay", DELAYED_FLOPS);

    // Registers before the experiment. The first setup phase falls in the first cycle with rst_n
    // high, while the block is still in reset, so it takes one wait state.
    repeat (RESET_CYCLES - 1) @(posedge clk);
    expect_register(REG_ID, 32'hFFFF_FFFF, ID_VALUE, 1);
    expect_register(REG_CTRL, 32'hFFFF_FFFF, CTRL_RESET, 0);
    apb_access(1'b1, REG_CTRL, CTRL_RESET, 0, read_data);
    expect_register(REG_CTRL, 32'hFFFF_FFFF, CTRL_RESET, 0);

    // Experiment
    while (output_index < expected_count && cycle < timeout_cycles) @(posedge clk);
    if (output_index < expected_count) fail("time-out before the last expected beat");
    if (input_index != input_count) fail("not every input beat was taken");
    repeat (DRAIN_CYCLES) @(posedge clk);

    // Registers after it
    expect_register(REG_STATUS, 32'h000F_0003, 32'd0, 0);
    expect_register(REG_ERR_FLAGS, 32'h0000_000F, 32'd0, 0);
    expect_register(REG_ROUNDS, 32'hFFFF_FFFF, rounds, 0);
    expect_register(REG_WINDOWS, 32'hFFFF_FFFF, rounds >= 23 ? (rounds - 23) / 11 + 2 : 1, 0);
    finish_test();
  end

endmodule
