// Top-level testbench of ufd_rdo_top
module tb;
  import ufd_rdo_pkg::*;
  import rdo_tb_pkg::*;
  import rdo_tb_env_pkg::*;
  import rdo_tests_traffic_pkg::*;
  import rdo_tests_errors_pkg::*;
  import rdo_tests_regs_pkg::*;
  import rdo_tests_reset_pkg::*;
  import rdo_tests_power_up_pkg::*;
  import rdo_tests_memory_reset_pkg::*;
  import rdo_tests_reset_transfers_pkg::*;
  import rdo_tests_mutants_pkg::*;
  import rdo_tests_flush_pkg::*;

  rdo_tb_if ports ();

  ufd_rdo_top dut (
      .fe_clk             (ports.fe_clk),
      .fe_rst_n           (ports.fe_rst_n),
      .result_axis_tdata  (ports.result_axis_tdata),
      .result_axis_tvalid (ports.result_axis_tvalid),
      .result_axis_tready (ports.result_axis_tready),
      .result_axis_tlast  (ports.result_axis_tlast),
      .result_axis_tuser  (ports.result_axis_tuser),
      .clk                (ports.clk),
      .rst_n              (ports.rst_n),
      .round_axis_tdata   (ports.round_axis_tdata),
      .round_axis_tvalid  (ports.round_axis_tvalid),
      .round_axis_tready  (ports.round_axis_tready),
      .round_axis_tlast   (ports.round_axis_tlast),
      .round_axis_tuser   (ports.round_axis_tuser),
      .decoder_axis_tdata (ports.decoder_axis_tdata),
      .decoder_axis_tvalid(ports.decoder_axis_tvalid),
      .decoder_axis_tready(ports.decoder_axis_tready),
      .decoder_axis_tlast (ports.decoder_axis_tlast),
      .decoder_axis_tuser (ports.decoder_axis_tuser),
      .feedback_valid     (ports.feedback_valid),
      .feedback_kind      (ports.feedback_kind),
      .feedback_group     (ports.feedback_group),
      .feedback_codewords (ports.feedback_codewords),
      .feedback_mask      (ports.feedback_mask),
      .logical_valid      (ports.logical_valid),
      .logical_outcome    (ports.logical_outcome),
      .logical_raw        (ports.logical_raw),
      .logical_basis      (ports.logical_basis),
      .logical_ok         (ports.logical_ok),
      .logical_experiment (ports.logical_experiment),
      .dec_rst_n          (ports.dec_rst_n),
      .psel               (ports.psel),
      .penable            (ports.penable),
      .pwrite             (ports.pwrite),
      .paddr              (ports.paddr),
      .pwdata             (ports.pwdata),
      .pstrb              (ports.pstrb),
      .pprot              (ports.pprot),
      .prdata             (ports.prdata),
      .pready             (ports.pready),
      .pslverr            (ports.pslverr),
      .irq                (ports.irq)
  );

  int fe_ps;
  int clk_ps;
  int phase_ps;

  // Clocks from plusargs; the cycle counts step just before each rising edge
  initial begin
    if (!$value$plusargs("fe_ps=%d", fe_ps)) fe_ps = 8000;
    if (!$value$plusargs("clk_ps=%d", clk_ps)) clk_ps = 15625;
    if (!$value$plusargs("phase_ps=%d", phase_ps)) phase_ps = 1234;
    ports.fe_ps = fe_ps;
    ports.clk_ps = clk_ps;
    ports.fe_rst_n = 0;
    ports.rst_n = 0;
    ports.fe_clk = 0;
    ports.clk = 0;
    ports.fe_cycle = 0;
    ports.clk_cycle = 0;
  end

  initial begin
    #(fe_ps / 2 + 100);
    forever begin
      ports.fe_cycle++;
      ports.fe_clk = 1;
      #(fe_ps / 2);
      ports.fe_clk = 0;
      #(fe_ps - fe_ps / 2);
    end
  end

  initial begin
    #(clk_ps / 2 + 100 + phase_ps);
    forever begin
      ports.clk_cycle++;
      ports.clk = 1;
      #(clk_ps / 2);
      ports.clk = 0;
      #(clk_ps - clk_ps / 2);
    end
  end

  // The units see rst_n one edge late, so their checkers wait out the first edges
  initial begin
    $assertoff(0, dut);
    repeat (3) @(posedge ports.clk);
    $asserton(0, dut);
  end

  initial begin
    string   name;
    int      seed;
    rdo_env  env;
    rdo_test test;
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rdo_log::test_name = name;
    rdo_log::seed = seed;
    #1;
    env  = new(ports, seed);
    test = null;
    test = traffic_test(name, env);
    if (test == null) test = error_test(name, env);
    if (test == null) test = register_test(name, env);
    if (test == null) test = reset_test(name, env);
    if (test == null) test = power_up_test(name, env);
    if (test == null) test = memory_reset_test(name, env);
    if (test == null) test = reset_transfer_test(name, env);
    if (test == null) test = mutant_test(name, env);
    if (test == null) test = flush_test(name, env);
    if (test == null) rdo_log::fail($sformatf("no test named %s", name));
    $display("test %s, seed %0d, fe %0d ps, clk %0d ps, phase %0d ps", name, seed, fe_ps, clk_ps,
             phase_ps);
    test.run();
    rdo_log::fail("the test returned without finishing");
  end

endmodule
