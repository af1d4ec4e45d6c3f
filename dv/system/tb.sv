// System testbench: the readout block feeding the released decoder
module tb;
  import ufd_rdo_pkg::*;
  import sys_tb_pkg::*;
  import sys_env_pkg::*;
  import sys_tests_pkg::*;

  sys_tb_if ports ();

  // The decoder's register port is left idle
  logic [31:0] decoder_prdata;
  logic        decoder_pready;
  logic        decoder_pslverr;
  logic        decoder_irq;

  ufd_rdo_top readout (
      .fe_clk             (ports.fe_clk),
      .fe_rst_n           (ports.fe_rst_n),
      .result_axis_tdata  (ports.result_axis_tdata),
      .result_axis_tvalid (ports.result_axis_tvalid),
      .result_axis_tready (ports.result_axis_tready),
      .result_axis_tlast  (ports.result_axis_tlast),
      .result_axis_tuser  (ports.result_axis_tuser),
      .clk                (ports.clk),
      .rst_n              (ports.rst_n),
      .round_axis_tdata   (ports.round_tdata),
      .round_axis_tvalid  (ports.round_tvalid),
      .round_axis_tready  (ports.round_tready),
      .round_axis_tlast   (ports.round_tlast),
      .round_axis_tuser   (ports.round_tuser),
      .decoder_axis_tdata (ports.decoded_tdata),
      .decoder_axis_tvalid(ports.decoded_tvalid),
      .decoder_axis_tready(ports.decoded_tready),
      .decoder_axis_tlast (ports.decoded_tlast),
      .decoder_axis_tuser (ports.decoded_tuser),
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

  ufd_top decoder (
      .clk          (ports.clk),
      .rst_n        (ports.dec_rst_n),
      .s_axis_tdata (ports.round_tdata),
      .s_axis_tvalid(ports.round_tvalid),
      .s_axis_tready(ports.round_tready),
      .s_axis_tlast (ports.round_tlast),
      .s_axis_tuser (ports.round_tuser),
      .m_axis_tdata (ports.decoded_tdata),
      .m_axis_tvalid(ports.decoded_tvalid),
      .m_axis_tready(ports.decoded_tready),
      .m_axis_tlast (ports.decoded_tlast),
      .m_axis_tuser (ports.decoded_tuser),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .paddr        (8'd0),
      .pwdata       (32'd0),
      .pstrb        (4'd0),
      .pprot        (3'd0),
      .prdata       (decoder_prdata),
      .pready       (decoder_pready),
      .pslverr      (decoder_pslverr),
      .irq          (decoder_irq)
  );

  int fe_ps;
  int clk_ps;
  int phase_ps;
  int timeout_us;

  initial begin
    if (!$value$plusargs("fe_ps=%d", fe_ps)) fe_ps = 8000;
    if (!$value$plusargs("clk_ps=%d", clk_ps)) clk_ps = 15625;
    if (!$value$plusargs("phase_ps=%d", phase_ps)) phase_ps = 1234;
    if (!$value$plusargs("timeout_us=%d", timeout_us)) timeout_us = 20000;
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

  // Both blocks see their reset one edge late, and the decoder one edge later still
  initial begin
    $assertoff(0, readout);
    $assertoff(0, decoder);
    repeat (4) @(posedge ports.clk);
    $asserton(0, readout);
    $asserton(0, decoder);
  end

  initial begin
    #(longint'(timeout_us) * 1000000);
    sys_log::fail($sformatf("timed out after %0d us", timeout_us));
  end

  initial begin
    string   name;
    int      seed;
    sys_env  env;
    sys_test test;
    if (!$value$plusargs("test=%s", name)) name = "sweep";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    sys_log::test_name = name;
    sys_log::seed = seed;
    #1;
    env  = new(ports, seed);
    test = new(env, name);
    $display("test %s, seed %0d, fe %0d ps, clk %0d ps, phase %0d ps", name, seed, fe_ps, clk_ps,
             phase_ps);
    test.run();
    if (!sys_log::passed) sys_log::fail("the test returned without a verdict");
  end

endmodule
