// Top-level testbench of ufd_top
//
// +test=<name>          test to run, one of the names in the case statement at the end
// +seed=<n>             seed of every random stream (default 1)
// +experiments=<n>      experiments to send
// +min_rounds=<n>       shortest random experiment (default 1)
// +max_rounds=<n>       longest random experiment (default 22)
// +rounds=<n>           latency and round_wrap: rounds to send (default 2000)
// +exp_rounds=<n>       latency: rounds per experiment (default 1000)
// +p=<real>             data error probability
// +q=<real>             measurement error probability
// +pred=<0|1>           PRED_EN for the whole test
// +weights=<stb>        W_SPACE, W_TIME and W_BOUND for the whole test as three digits (213)
// +random_weights       new random CTRL fields before every experiment
// +gap=<percent>        chance of an idle cycle before an input beat
// +stall=<percent>      chance of TREADY low in a cycle on the output
// +stall_window=<n>     now and then hold TREADY low for up to n cycles on the output
// +paced                one round every 64 cycles on the input
// +case=<path>          directed case file
// +variant=<name>       variant of the framing, sequence, backpressure, trailer race, abort,
//                       reset release and register sampling tests
// +reset_event=<name>   extract, scan, drain or peel: the phase that reset interrupts, or
//                       union or seed: the transfer that reset_peel_busy resets on
// +reset_nth=<n>        which occurrence of that phase (default 1)
// +trace_compare=0      skip the per-basis comparison with the model trace (invariants only)
// +watchdog=<cycles>    cycles without stream progress before a run fails (default 200000)
// +max_cycles=<cycles>  hard limit on the run length
module tb;
  import ufd_pkg::*;
  import ufd_tb_pkg::*;
  import ufd_tb_case_pkg::*;

  logic        clk;
  logic        rst_n;
  logic [31:0] s_axis_tdata;
  logic        s_axis_tvalid;
  logic        s_axis_tready;
  logic        s_axis_tlast;
  logic [ 1:0] s_axis_tuser;
  logic [31:0] m_axis_tdata;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic        m_axis_tlast;
  logic        m_axis_tuser;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [ 7:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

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

  ufd_tb_stream_source u_source (
    .clk   (clk),
    .rst_n (rst_n),
    .tdata (s_axis_tdata),
    .tvalid(s_axis_tvalid),
    .tready(s_axis_tready),
    .tlast (s_axis_tlast),
    .tuser (s_axis_tuser)
  );

  ufd_tb_stream_sink u_sink (
    .clk   (clk),
    .rst_n (rst_n),
    .tdata (m_axis_tdata),
    .tvalid(m_axis_tvalid),
    .tready(m_axis_tready),
    .tlast (m_axis_tlast),
    .tuser (m_axis_tuser)
  );

  ufd_tb_apb_master u_apb (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pprot  (pprot),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr)
  );

  // Plusargs
  string       test_name;
  int unsigned seed;
  int          experiments;
  int          min_rounds;
  int          max_rounds;
  int          total_rounds;
  int          experiment_rounds;
  real         p_data;
  real         q_measure;
  int          pred;
  string       weights;
  bit          random_weights;
  int unsigned gap_percent;
  int unsigned stall_percent;
  int unsigned stall_window;
  bit          paced;
  string       case_path;
  string       variant;
  string       reset_event;
  int          reset_nth;
  longint      watchdog_cycles;
  longint      max_cycles;

  int unsigned stimulus_state;
  longint      last_progress;
  longint      last_sequence_event;
  longint      reset_release_cycle;
  bit          reset_before;

  // Clock, counted before each rising edge so every process sees the same cycle number
  initial begin
    clk = 1'b0;
    cycle_count = 0;
    forever begin
      #8;
      cycle_count++;
      clk = 1'b1;
      #8;
      clk = 1'b0;
    end
  end

  // Checks in every cycle. The block registers rst_n once, so it is in reset in the cycles that
  // follow an edge sampling rst_n low, and the edge that first samples it low is a normal one.
  initial begin
    last_progress = 0;
    last_sequence_event = -1;
    reset_before = 1'b1;
    forever begin
      @(posedge clk);
      if (ufd_tb_error_count() > 0) fail("an assertion failed, see the error above");
      if (!reset_before && (s_axis_tready || m_axis_tvalid || pready || pslverr || irq ||
                            prdata != '0)) begin
        fail($sformatf("during reset: s_axis_tready %0d m_axis_tvalid %0d pready %0d pslverr %0d irq %0d prdata %h",
                       s_axis_tready, m_axis_tvalid, pready, pslverr, irq, prdata));
      end
      if (reset_before && dut.sequence_event) last_sequence_event = cycle_count;
      if (u_source.last_accept_cycle > last_progress) last_progress = u_source.last_accept_cycle;
      if (u_sink.last_beat_cycle > last_progress) last_progress = u_sink.last_beat_cycle;
      if (rst_n && !u_sink.stall && (u_source.pending.size() > 0 || ufd_model_out_count() > 0) &&
          cycle_count - last_progress > watchdog_cycles) begin
        fail($sformatf("watchdog: no stream progress for %0d cycles with %0d beats to send and %0d expected",
                       watchdog_cycles, u_source.pending.size(), ufd_model_out_count()));
      end
      if (u_sink.stall || !reset_before) last_progress = cycle_count;
      if (cycle_count > max_cycles) fail($sformatf("run passed +max_cycles=%0d", max_cycles));
      reset_before = rst_n;
    end
  end

  // The units see rst_n one edge late, so at the first edge after power-up they still hold
  // their random contents with their own reset not yet low. Their checkers are held off for
  // that edge alone.
  initial begin
    $assertoff(0, dut);
    @(posedge clk);
    #1;
    $asserton(0, dut);
  end

  // Reset, waits and register helpers

  // rst_n low for cycles + 1 edges. The source may still hand over a beat at the first of them,
  // so its queue is emptied one edge later.
  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    u_source.flush();
    repeat (cycles - 1) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    reset_release_cycle = cycle_count;
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_outputs(longint timeout = 5_000_000);
    longint start;
    start = cycle_count;
    while (!(u_source.idle() && ufd_model_out_count() == 0)) begin
      @(posedge clk);
      if (cycle_count - start > timeout) begin
        fail($sformatf("outputs did not drain: %0d beats to send, %0d expected",
                       u_source.pending.size(), ufd_model_out_count()));
      end
    end
  endtask

  task automatic wait_accepted_rounds(longint count);
    longint start;
    start = cycle_count;
    while (u_source.accepted_rounds < count) begin
      @(posedge clk);
      if (cycle_count - start > 1_000_000) fail($sformatf("round %0d was never accepted", count));
    end
  endtask

  task automatic wait_idle(longint timeout = 5_000_000);
    logic [31:0] status;
    longint start;
    wait_outputs(timeout);
    start = cycle_count;
    forever begin
      u_apb.read(REG_STATUS, status);
      if (!status[0] && status[19:16] == 4'd0) break;
      if (cycle_count - start > 100_000) fail($sformatf("block stays busy, STATUS %h", status));
      wait_cycles(16);
    end
  endtask

  task automatic expect_reg(logic [7:0] address, logic [31:0] expected, string what);
    logic [31:0] value;
    u_apb.read(address, value);
    if (value !== expected) begin
      fail($sformatf("%s: register %h reads %h, expected %h", what, address, value, expected));
    end
  endtask

  task automatic write_cfg(cfg_t cfg);
    u_apb.write(REG_CTRL, cfg_to_ctrl(cfg));
    apply_model_cfg(cfg);
  endtask

  task automatic check_reset_registers(string when);
    expect_reg(REG_ID, ID_VALUE, when);
    expect_reg(REG_CTRL, CTRL_RESET, when);
    expect_reg(REG_STATUS, 32'd0, when);
    expect_reg(REG_ERR_FLAGS, 32'd0, when);
    expect_reg(REG_ERR_ENABLE, 32'd0, when);
    expect_reg(REG_BACKLOG_HWM, 32'd0, when);
    expect_reg(REG_LATENCY_HWM, 32'd0, when);
    expect_reg(REG_LATENCY_LAST, 32'd0, when);
    expect_reg(REG_ROUNDS, 32'd0, when);
    expect_reg(REG_WINDOWS, 32'd0, when);
    expect_reg(REG_OVERFLOWS, 32'd0, when);
    expect_reg(REG_FRAMING_ERRS, 32'd0, when);
    expect_reg(REG_SEQUENCE_ERRS, 32'd0, when);
    expect_reg(REG_CAPACITY_ERRS, 32'd0, when);
    if (irq) fail($sformatf("%s: irq high", when));
  endtask

  // Stimulus helpers

  function automatic int unsigned experiment_seed(int index);
    return mix_seed(seed, 32'h1000 + index);
  endfunction

  function automatic int random_rounds(int low, int high);
    return low + int'(next_random(stimulus_state) % (high - low + 1));
  endfunction

  function automatic int windows_of(int rounds);
    return (rounds >= 23) ? (rounds - 23) / 11 + 2 : 1;
  endfunction

  function automatic cfg_t random_cfg();
    cfg_t cfg;
    cfg.weight_space = 2'(next_random(stimulus_state));
    cfg.weight_time = 2'(next_random(stimulus_state));
    cfg.weight_bound = 2'(next_random(stimulus_state));
    cfg.predecoder_en = 1'(next_random(stimulus_state));
    return cfg;
  endfunction

  task automatic send_noise_experiment(int unsigned experiment_seed_value, int rounds, real p,
                                       real q);
    ufd_noise_experiment(int'(experiment_seed_value), rounds, p, q);
    for (int r = 0; r < rounds; r++) u_source.push_noise_round(r, rounds);
  endtask

  // Noise rounds kept aside, so that parts of an experiment can be sent at chosen moments
  task automatic noise_rounds(int unsigned experiment_seed_value, int rounds, real p, real q,
                              ref det_row_t rows_x[$], ref det_row_t rows_z[$]);
    rows_x.delete();
    rows_z.delete();
    ufd_noise_experiment(int'(experiment_seed_value), rounds, p, q);
    for (int r = 0; r < rounds; r++) begin
      bit [127:0] words;
      ufd_noise_round(r, words);
      rows_x.push_back({words[59:32], words[31:0]});
      rows_z.push_back({words[123:96], words[95:64]});
    end
  endtask

  task automatic push_rows(ref det_row_t rows_x[$], ref det_row_t rows_z[$], input int from,
                           input int to, input bit closes);
    int rounds;
    rounds = rows_x.size();
    for (int r = from; r <= to; r++) begin
      u_source.push_round(rows_x[r], rows_z[r], r == 0, closes && r == rounds - 1, 1'b1,
                          closes && r == rounds - 1);
    end
  endtask

  task automatic throttle(int beats);
    while (u_source.pending.size() > beats) @(posedge clk);
  endtask

  task automatic run_clean_experiments(int count, int rounds, real p);
    for (int e = 0; e < count; e++) begin
      send_noise_experiment(experiment_seed(32'h800 + e), rounds, p, p);
    end
    wait_outputs();
  endtask

  function automatic logic [31:0] trailer_status(int index);
    if (index >= trailers.size()) begin
      fail($sformatf("trailer %0d missing, %0d received", index, trailers.size()));
    end
    return trailers[index].status;
  endfunction

  task automatic finish_test();
    wait_outputs();
    wait_cycles(300);
    if (ufd_model_out_count() != 0) fail("model still expects output at the end");
    if (check_final_syndrome && final_syndrome_x.size() != 0) begin
      fail($sformatf("%0d experiments ended without a trailer", final_syndrome_x.size()));
    end
    $display("summary: %0d cycles, %0d input beats, %0d output beats, %0d records, %0d trailers",
             cycle_count, u_source.accepted_beats, u_sink.beats, u_sink.records,
             u_sink.trailer_count);
    $display("summary: %0d windows, %0d basis decodes matched the model trace, %0d aborted",
             dut.u_tb_monitor.handoffs, dut.u_tb_monitor.bases_compared,
             dut.u_tb_monitor.bases_aborted);
    $display("TEST PASSED");
    $finish;
  endtask

  // Random experiments

  task automatic test_random();
    cfg_t cfg;
    check_final_syndrome = 1'b1;
    for (int e = 0; e < experiments; e++) begin
      int rounds;
      rounds = random_rounds(min_rounds, max_rounds);
      if (random_weights) begin
        wait_idle();
        cfg = random_cfg();
        write_cfg(cfg);
        $display("experiment %0d: %0d rounds, %s", e, rounds, cfg_name(cfg));
      end
      send_noise_experiment(experiment_seed(e), rounds, p_data, q_measure);
      throttle(4096);
    end
    finish_test();
  endtask

  // Back-to-back experiments with STATUS read after each

  task automatic test_back_to_back();
    longint sent_rounds;
    int expected_windows;
    int max_backlog;
    int max_latency;
    logic [31:0] status;
    logic [31:0] value;
    check_final_syndrome = 1'b1;
    sent_rounds = 0;
    expected_windows = 0;
    max_backlog = 0;
    for (int e = 0; e < experiments; e++) begin
      int rounds;
      rounds = random_rounds(min_rounds, max_rounds);
      send_noise_experiment(experiment_seed(e), rounds, p_data, q_measure);
      wait_accepted_rounds(sent_rounds + longint'(rounds));
      sent_rounds += longint'(rounds);
      expected_windows += windows_of(rounds);
      u_apb.read(REG_STATUS, status);
      if (int'(status[14:8]) > int'(STORE_ROUNDS) || status[19:16] > 4'd8 ||
          (status[19:16] != 4'd0 && !status[0]) || status[31:20] != '0 || status[15] ||
          status[7:2] != '0) begin
        fail($sformatf("experiment %0d: STATUS %h out of range", e, status));
      end
      if (int'(status[14:8]) > max_backlog) max_backlog = int'(status[14:8]);
    end
    wait_idle();
    expect_reg(REG_STATUS, 32'd0, "after the last experiment");
    expect_reg(REG_ROUNDS, 32'(sent_rounds), "rounds stored");
    expect_reg(REG_WINDOWS, 32'(expected_windows), "windows handed off");
    u_apb.read(REG_BACKLOG_HWM, value);
    if (int'(value) < max_backlog || int'(value) > int'(STORE_ROUNDS)) begin
      fail($sformatf("BACKLOG_HWM %0d, backlog up to %0d read", value, max_backlog));
    end
    max_latency = 0;
    foreach (dut.u_tb_monitor.windows[k]) begin
      if (dut.u_tb_monitor.windows[k].latency > max_latency) begin
        max_latency = dut.u_tb_monitor.windows[k].latency;
      end
    end
    expect_reg(REG_LATENCY_LAST, 32'(dut.u_tb_monitor.windows[$].latency), "latest latency");
    expect_reg(REG_LATENCY_HWM, 32'(max_latency), "longest latency");
    expect_reg(REG_ERR_FLAGS, ((u_source.waiting_cycles > 0) ? 32'd1 << FLAG_OVERFLOW : 32'd0) |
               ((dut.u_tb_monitor.bases_aborted > 0) ? 32'd1 << FLAG_CAPACITY : 32'd0),
               "overflow flag when the input stalled, capacity flag when a basis aborted");
    expect_reg(REG_OVERFLOWS, 32'(u_source.waiting_cycles), "cycles with a beat waiting");
    expect_reg(REG_CAPACITY_ERRS, 32'(dut.u_tb_monitor.bases_aborted), "aborted basis decodes");
    $display("back to back: %0d experiments, %0d rounds, %0d windows, backlog up to %0d read",
             experiments, sent_rounds, expected_windows, max_backlog);
    finish_test();
  endtask

  // Output stalled while rounds keep arriving

  task automatic test_backpressure();
    logic [31:0] status;
    logic [31:0] flags;
    longint start;
    check_final_syndrome = 1'b1;
    u_sink.stall = 1'b1;
    if (variant == "windows") begin
      for (int e = 0; e < 40; e++) send_noise_experiment(experiment_seed(e), 1, 0.01, 0.01);
    end else begin
      for (int e = 0; e < 2; e++) send_noise_experiment(experiment_seed(e), 120, 0.01, 0.01);
    end

    // TREADY must drop once the store is full
    start = cycle_count;
    while (u_source.waiting_cycles < 300) begin
      @(posedge clk);
      if (cycle_count - start > 200_000) fail("s_axis_tready never dropped with the output stalled");
    end
    u_apb.read(REG_STATUS, status);
    if (!s_axis_tready && !(status[14:8] == 7'(STORE_ROUNDS) || status[19:16] == 4'd8)) begin
      fail($sformatf("input stalled with STATUS %h, neither 64 rounds nor 8 windows held", status));
    end
    $display("stalled: STATUS %h, %0d cycles with a beat waiting", status,
             u_source.waiting_cycles);
    u_apb.read(REG_ERR_FLAGS, flags);
    if (!flags[FLAG_OVERFLOW]) fail($sformatf("ERR_FLAGS %h without the overflow flag", flags));

    u_sink.stall = 1'b0;
    wait_idle();
    expect_reg(REG_OVERFLOWS, 32'(u_source.waiting_cycles), "cycles with a beat waiting");
    finish_test();
  endtask

  // Output held until a finished window waits for room in the two-window buffer. Four windows
  // of one experiment, so the fourth could start if decoding did not stop.
  task automatic test_handoff_wait();
    logic [31:0] status;
    longint start;
    check_final_syndrome = 1'b1;
    u_sink.stall = 1'b1;
    send_noise_experiment(experiment_seed(0), 55, p_data, q_measure);
    send_noise_experiment(experiment_seed(1), 33, p_data, q_measure);

    start = cycle_count;
    while (dut.u_tb_monitor.bases_compared < 6) begin
      @(posedge clk);
      if (cycle_count - start > 200_000) fail("the third window was never decoded");
    end
    wait_cycles(2000);
    if (u_sink.beats != 0) fail("output beats taken with TREADY held low");
    if (!m_axis_tvalid) fail("no output beat offered with three windows decoded");
    if (dut.u_tb_monitor.handoffs != 2) begin
      fail($sformatf("%0d windows handed off with the output stalled, the buffer holds two",
                     dut.u_tb_monitor.handoffs));
    end
    if (dut.u_tb_monitor.bases_compared != 6 || dut.u_tb_monitor.basis_running) begin
      fail("decoding went on while a finished window waited for the output buffer");
    end
    u_apb.read(REG_STATUS, status);
    if (!status[0]) fail($sformatf("STATUS %h not busy with a finished window waiting", status));
    $display("hand-off held: %0d windows handed off, STATUS %h, %0d cycles with a beat waiting on the input",
             dut.u_tb_monitor.handoffs, status, u_source.waiting_cycles);

    u_sink.stall = 1'b0;
    wait_idle();
    expect_reg(REG_WINDOWS, 32'(windows_of(55) + windows_of(33)), "windows handed off");
    finish_test();
  endtask

  // Final round and a new experiment while a window is decoding

  task automatic test_final_inflight();
    det_row_t first_x[$];
    det_row_t first_z[$];
    det_row_t second_x[$];
    det_row_t second_z[$];
    longint start;
    check_final_syndrome = 1'b1;
    noise_rounds(experiment_seed(0), 33, 0.01, 0.01, first_x, first_z);
    noise_rounds(experiment_seed(1), 33, 0.01, 0.01, second_x, second_z);

    push_rows(first_x, first_z, 0, 21, 1'b1);
    start = cycle_count;
    while (!dut.ctrl.basis_start) begin
      @(posedge clk);
      if (cycle_count - start > 100_000) fail("window 0 never started");
    end
    push_rows(first_x, first_z, 22, 32, 1'b1);
    push_rows(second_x, second_z, 0, 32, 1'b1);

    // A third experiment lands while the second one's last window decodes
    while (!(dut.ctrl.basis_start && !dut.ctrl.ctx.open_top && dut.u_tb_monitor.experiments_started == 2)) begin
      @(posedge clk);
      if (cycle_count - start > 1_000_000) fail("last window of the second experiment never started");
    end
    send_noise_experiment(experiment_seed(2), 12, 0.01, 0.01);
    finish_test();
  endtask

  // Framing errors

  task automatic push_malformed(det_row_t row_x, det_row_t row_z, int beats_sent, bit with_last,
                                logic [1:0] marks);
    logic [31:0] words[4];
    words[0] = row_x[31:0];
    words[1] = {4'd0, row_x[59:32]};
    words[2] = row_z[31:0];
    words[3] = {4'd0, row_z[59:32]};
    for (int k = 0; k < beats_sent; k++) begin
      beat_t beat;
      beat = '{data: words[k], last: with_last && k == beats_sent - 1, user: marks,
               round_start: k == 0, closes_experiment: 1'b0, final_x: '0, final_z: '0};
      u_source.push(beat);
    end
  endtask

  task automatic test_framing();
    det_row_t rows_x[$];
    det_row_t rows_z[$];
    det_row_t next_x[$];
    det_row_t next_z[$];
    logic [31:0] status;
    int expected_trailers;
    check_final_syndrome = 1'b0;
    noise_rounds(experiment_seed(0), 15, 0.01, 0.01, rows_x, rows_z);
    case (variant)
      "early0", "early1", "early2": begin
        int beats;
        beats = variant.substr(5, 5).atoi() + 1;
        push_rows(rows_x, rows_z, 0, 6, 1'b1);
        push_malformed(rows_x[7], rows_z[7], beats, 1'b1, 2'b00);
        push_rows(rows_x, rows_z, 7, 14, 1'b1);
        expected_trailers = 1;
      end
      "missing": begin
        push_rows(rows_x, rows_z, 0, 6, 1'b1);
        push_malformed(rows_x[7], rows_z[7], 4, 1'b0, 2'b00);
        push_rows(rows_x, rows_z, 7, 14, 1'b1);
        expected_trailers = 1;
      end
      "final_missing": begin
        noise_rounds(experiment_seed(1), 14, 0.01, 0.01, next_x, next_z);
        push_rows(rows_x, rows_z, 0, 13, 1'b1);
        push_malformed(rows_x[14], rows_z[14], 4, 1'b0, 2'b10);
        push_rows(next_x, next_z, 0, 13, 1'b1);
        expected_trailers = 2;
      end
      default: fail($sformatf("framing variant '%s'", variant));
    endcase
    wait_outputs();
    if (trailers.size() != expected_trailers) begin
      fail($sformatf("%0d trailers after the damaged traffic, expected %0d", trailers.size(),
                     expected_trailers));
    end
    for (int k = 0; k < expected_trailers; k++) begin
      status = trailer_status(k);
      if (!status[TRAILER_FRAMING]) fail($sformatf("trailer %0d status %h lacks the framing mark", k, status));
    end
    status = trailer_status(0);
    if (variant == "final_missing" && !status[TRAILER_LOST_FINAL]) begin
      fail($sformatf("first trailer status %h lacks the lost final round mark", status));
    end
    expect_reg(REG_FRAMING_ERRS, 32'd1, "one framing error");
    u_apb.read(REG_ERR_FLAGS, status);
    if (status != 32'(1 << FLAG_FRAMING)) fail($sformatf("ERR_FLAGS %h after a framing error", status));

    // Clean traffic afterwards carries no marks
    wait_idle();
    run_clean_experiments(1, 20, 0.01);
    status = trailer_status(expected_trailers);
    if (status[19:16] != 4'd0) fail($sformatf("clean trailer status %h carries marks", status));
    finish_test();
  endtask

  // Sequence errors

  task automatic test_sequence();
    det_row_t rows_x[$];
    det_row_t rows_z[$];
    det_row_t next_x[$];
    det_row_t next_z[$];
    logic [31:0] status;
    check_final_syndrome = 1'b0;
    noise_rounds(experiment_seed(0), 20, 0.01, 0.01, rows_x, rows_z);
    case (variant)
      "outside": begin
        // Unmarked and final-only rounds with no experiment open are both dropped
        u_source.push_round(rows_x[3], rows_z[3], 1'b0, 1'b0, 1'b1, 1'b0);
        u_source.push_round(rows_x[4], rows_z[4], 1'b0, 1'b1, 1'b1, 1'b0);
        push_rows(rows_x, rows_z, 0, 19, 1'b1);
        wait_outputs();
        expect_reg(REG_SEQUENCE_ERRS, 32'd2, "two rounds outside an experiment");
        if (trailers.size() != 1) fail($sformatf("%0d trailers, expected 1", trailers.size()));
        status = trailer_status(0);
        if (status[19:16] != 4'd0) fail($sformatf("trailer status %h carries marks", status));
      end
      "first_inside": begin
        noise_rounds(experiment_seed(1), 20, 0.01, 0.01, next_x, next_z);
        push_rows(rows_x, rows_z, 0, 14, 1'b0);
        push_rows(next_x, next_z, 0, 19, 1'b1);
        wait_outputs();
        expect_reg(REG_SEQUENCE_ERRS, 32'd1, "first mark inside an experiment");
        if (trailers.size() != 2) fail($sformatf("%0d trailers, expected 2", trailers.size()));
        status = trailer_status(0);
        if (!status[TRAILER_SEQUENCE] || !status[TRAILER_LOST_FINAL] || status[15:0] != 16'd16) begin
          fail($sformatf("closed experiment's trailer status %h, expected 16 rounds, sequence and lost final",
                         status));
        end
        status = trailer_status(1);
        if (status[19:16] != 4'd0) begin
          fail($sformatf("new experiment's trailer status %h carries marks", status));
        end
      end
      default: fail($sformatf("sequence variant '%s'", variant));
    endcase
    u_apb.read(REG_ERR_FLAGS, status);
    if (status != 32'(1 << FLAG_SEQUENCE)) fail($sformatf("ERR_FLAGS %h after sequence errors", status));
    wait_idle();
    finish_test();
  endtask

  // Capacity abort, then clean windows

  task automatic test_capacity();
    logic [31:0] flags;
    int first_clean;
    check_final_syndrome = 1'b1;
    u_apb.write(REG_ERR_ENABLE, 32'h8);
    send_noise_experiment(experiment_seed(0), 22, p_data, q_measure);
    send_noise_experiment(experiment_seed(1), 33, p_data, q_measure);
    wait_outputs();
    if (dut.u_tb_monitor.bases_aborted == 0) fail("no basis was aborted by the dense windows");
    if (u_sink.error_records == 0) fail("no record carries the error bit");
    flags = trailer_status(0) | trailer_status(1);
    if (!flags[TRAILER_CAPACITY]) fail("no trailer carries the capacity bit");
    expect_reg(REG_CAPACITY_ERRS, 32'(dut.u_tb_monitor.bases_aborted), "aborted basis decodes");
    u_apb.read(REG_ERR_FLAGS, flags);
    if (!flags[FLAG_CAPACITY]) fail($sformatf("ERR_FLAGS %h without the capacity flag", flags));
    if (!irq) fail("irq low with the capacity flag enabled");
    $display("capacity: %0d of %0d basis decodes aborted, %0d on a full queue, %0d at step 63",
             dut.u_tb_monitor.bases_aborted, dut.u_tb_monitor.bases_compared,
             dut.u_tb_monitor.queue_aborts, dut.u_tb_monitor.step_aborts);

    first_clean = trailers.size();
    run_clean_experiments(3, 33, 0.003);
    for (int k = first_clean; k < trailers.size(); k++) begin
      flags = trailer_status(k);
      if (flags[TRAILER_CAPACITY]) fail("clean experiment marked with a capacity abort");
    end
    finish_test();
  endtask

  // Reset tests

  // Clean experiments straight after a reset, with the counters starting from zero
  task automatic check_after_reset(int count, int rounds);
    int first_trailer;
    logic [31:0] flags;
    first_trailer = trailers.size();
    run_clean_experiments(count, rounds, 0.01);
    wait_idle();
    if (trailers.size() != first_trailer + count) begin
      fail($sformatf("%0d trailers after the reset, expected %0d", trailers.size() - first_trailer,
                     count));
    end
    for (int k = first_trailer; k < trailers.size(); k++) begin
      if (trailers[k].records != rounds || trailers[k].status[15:0] != 16'(rounds) ||
          trailers[k].status[19:16] != 4'd0) begin
        fail($sformatf("experiment %0d after the reset: %0d records, trailer status %h",
                       k - first_trailer, trailers[k].records, trailers[k].status));
      end
    end
    expect_reg(REG_ROUNDS, 32'(count * rounds), "rounds stored since the reset");
    expect_reg(REG_WINDOWS, 32'(count * windows_of(rounds)), "windows since the reset");
    u_apb.read(REG_ERR_FLAGS, flags);
    if (flags[3:1] != 3'd0) fail($sformatf("ERR_FLAGS %h after clean experiments", flags));
  endtask

  task automatic test_reset_idle();
    check_final_syndrome = 1'b1;
    write_cfg('{weight_space: 2'd1, weight_time: 2'd3, weight_bound: 2'd2, predecoder_en: 1'b0});
    u_apb.write(REG_ERR_ENABLE, 32'hF);
    run_clean_experiments(1, 33, 0.01);
    wait_idle();
    apply_reset(6);
    check_reset_registers("after reset");
    run_clean_experiments(1, 33, 0.01);
    finish_test();
  endtask

  task automatic wait_phase(string name, int nth);
    int seen;
    longint start;
    seen = 0;
    start = cycle_count;
    while (seen < nth) begin
      @(posedge clk);
      case (name)
        "extract": if (dut.ctrl.extract_start) seen++;
        "scan": if (dut.ctrl.scan_start) seen++;
        "drain": if (dut.ctrl.drain_start) seen++;
        "peel": if (dut.ctrl.drain_done && dut.ctrl.active_clusters == '0) seen++;
        default: fail($sformatf("reset event '%s'", name));
      endcase
      if (cycle_count - start > 2_000_000) fail($sformatf("phase %s seen %0d times only", name, seen));
    end
  endtask

  task automatic test_reset_phase();
    int delay;
    check_final_syndrome = 1'b1;
    for (int e = 0; e < 6; e++) send_noise_experiment(experiment_seed(e), 33, 0.01, 0.01);
    wait_phase(reset_event, reset_nth);
    case (reset_event)
      "extract": delay = 1 + int'(next_random(stimulus_state) % 8);
      "scan": delay = 1 + int'(next_random(stimulus_state) % 3);
      "drain": delay = int'(next_random(stimulus_state) % 2);
      default: delay = 0;
    endcase
    wait_cycles(delay);
    $display("reset in phase %s (occurrence %0d) at cycle %0d, %0d windows handed off before",
             reset_event, reset_nth, cycle_count, dut.u_tb_monitor.handoffs);
    apply_reset(5);
    check_reset_registers("after reset in mid-traffic");
    run_clean_experiments(2, 33, 0.01);
    finish_test();
  endtask

  // Reset in the cycle of a union or a seed that finds the peel unit busy
  task automatic test_reset_peel_busy();
    int seen;
    longint start;
    check_final_syndrome = 1'b1;
    for (int e = 0; e < 6; e++) send_noise_experiment(experiment_seed(e), 33, 0.01, 0.01);
    seen = 0;
    start = cycle_count;
    while (seen < reset_nth) begin
      bit hit;
      @(posedge clk);
      case (reset_event)
        "union": hit = dut.union_bus.valid && dut.union_bus.ready;
        "seed": hit = dut.seed_bus.fire;
        default: fail($sformatf("reset event '%s'", reset_event));
      endcase
      if (hit && !dut.ctrl.peel_idle) seen++;
      if (cycle_count - start > 2_000_000) fail($sformatf("%s with the peel unit busy seen %0d times only",
                                                          reset_event, seen));
    end
    $display("reset at a %s with the peel unit busy (occurrence %0d) at cycle %0d, %0d windows handed off before",
             reset_event, reset_nth, cycle_count, dut.u_tb_monitor.handoffs);
    apply_reset(5);
    check_reset_registers("after reset with the peel unit busy");
    check_after_reset(2, 33);
    finish_test();
  endtask

  task automatic test_reset_carry();
    ufd_tb_case_experiment experiment;
    longint start;
    check_final_syndrome = 1'b1;

    // Misread outcomes in round 10 leave a timelike correction across the commit boundary
    experiment = new();
    experiment.rounds = 33;
    experiment.measure_basis.push_back(BASIS_X);
    experiment.measure_detector.push_back(33);
    experiment.measure_round.push_back(10);
    experiment.measure_basis.push_back(BASIS_Z);
    experiment.measure_detector.push_back(12);
    experiment.measure_round.push_back(10);
    for (int r = 0; r < 26; r++) begin
      det_row_t row_x;
      det_row_t row_z;
      frame_t errors_x;
      frame_t errors_z;
      experiment.outcomes(r, row_x, row_z, errors_x, errors_z);
      u_source.push_round(row_x, row_z, r == 0, 1'b0, 1'b1, 1'b0);
    end
    start = cycle_count;
    while (dut.u_tb_monitor.handoffs == 0) begin
      @(posedge clk);
      if (cycle_count - start > 200_000) fail("window 0 was never handed off");
    end
    if (dut.u_top_checker.carry_expected[0] == '0 || dut.u_top_checker.carry_expected[1] == '0) begin
      fail("window 0 left no carry, so the test does not reset with one pending");
    end
    wait_cycles(int'(next_random(stimulus_state) % 20));
    apply_reset(4);
    check_reset_registers("after reset with a carry pending");
    run_clean_experiments(2, 33, 0.01);
    finish_test();
  endtask

  task automatic test_reset_stalled();
    longint start;
    check_final_syndrome = 1'b1;
    u_sink.stall = 1'b1;
    for (int e = 0; e < 3; e++) send_noise_experiment(experiment_seed(e), 33, 0.01, 0.01);
    start = cycle_count;
    while (!(m_axis_tvalid && dut.u_tb_monitor.handoffs >= 2)) begin
      @(posedge clk);
      if (cycle_count - start > 500_000) fail("output never stalled with two windows decoded");
    end
    wait_cycles(100);
    if (!m_axis_tvalid) fail("m_axis_tvalid dropped while the beat was not taken");
    apply_reset(5);
    u_sink.stall = 1'b0;
    check_reset_registers("after reset with the output stalled");
    run_clean_experiments(2, 33, 0.01);
    finish_test();
  endtask

  task automatic test_reset_first_cycle();
    logic [31:0] data;
    bit error;
    bit apb_done;
    longint release_cycle;
    longint apb_cycle;
    check_final_syndrome = 1'b1;
    run_clean_experiments(1, 22, 0.01);
    wait_idle();

    // Every port offers a transfer from the first cycle with rst_n high. The APB setup phase in
    // that cycle meets the block in reset and takes one wait state, and the input beat waits
    // for the cycle after it.
    u_sink.stall_percent = 0;
    u_sink.stall_window = 0;
    rst_n <= 1'b0;
    @(posedge clk);
    u_source.offer_in_reset = 1'b1;
    send_noise_experiment(experiment_seed(5), 22, 0.01, 0.01);
    wait_cycles(5);
    rst_n <= 1'b1;
    apb_done = 1'b0;
    fork
      begin
        u_apb.access_now(1'b0, REG_ID, 32'd0, 4'd0, data, error);
        apb_cycle = cycle_count;
        apb_done = 1'b1;
      end
    join_none
    @(posedge clk);
    release_cycle = cycle_count;
    wait_cycles(3);
    u_source.offer_in_reset = 1'b0;
    if (u_source.first_accept_cycle != release_cycle + 1) begin
      fail($sformatf("first input beat taken at cycle %0d, rst_n first sampled high at cycle %0d",
                     u_source.first_accept_cycle, release_cycle));
    end
    if (!apb_done || apb_cycle != release_cycle + 2 || u_apb.last_wait_states != 1 || error ||
        data != ID_VALUE) begin
      fail($sformatf("APB read of ID from the first cycle with rst_n high: done %0d at %0d, %0d wait states, data %h, PSLVERR %0d",
                     apb_done, apb_cycle, u_apb.last_wait_states, data, error));
    end
    u_sink.stall_percent = stall_percent;
    u_sink.stall_window = stall_window;
    finish_test();
  endtask

  // State that reset must undo, left in the registers before each reset below
  task automatic dirty_registers(int index);
    det_row_t rows_x[$];
    det_row_t rows_z[$];
    write_cfg('{weight_space: 2'd3, weight_time: 2'd1, weight_bound: 2'd0, predecoder_en: 1'b0});
    u_apb.write(REG_ERR_ENABLE, 32'hF);
    noise_rounds(experiment_seed(32'h300 + index), 1, 0.01, 0.01, rows_x, rows_z);
    u_source.push_round(rows_x[0], rows_z[0], 1'b0, 1'b0, 1'b1, 1'b0);
    wait_outputs();
    wait_irq(1'b1, "sequence flag before the reset");
  endtask

  // rst_n low for low_edges edges from the next one, returning right after the last edge that
  // samples it low, so the caller's next setup phase is the first cycle with rst_n high
  task automatic reset_for(int low_edges, output longint high_edge);
    rst_n <= 1'b0;
    repeat (low_edges) @(posedge clk);
    rst_n <= 1'b1;
    high_edge = cycle_count + 1;
  endtask

  // The first transfer after reset, in the first or second cycle with rst_n high: an APB access
  // (read_first, read_second) or an input beat (beat_first, beat_second). Reads complete at the
  // same edge either way, one after a wait state and one without.
  task automatic test_reset_release();
    bit second;
    bit beats;
    int runs;
    second = variant == "read_second" || variant == "beat_second";
    beats = variant == "beat_first" || variant == "beat_second";
    if (variant != "read_first" && variant != "read_second" && !beats) begin
      fail($sformatf("reset release variant '%s'", variant));
    end
    check_final_syndrome = 1'b0;
    runs = beats ? 6 : 8;
    u_sink.stall_percent = 0;
    u_sink.stall_window = 0;

    for (int k = 0; k < runs; k++) begin
      int low_edges;
      longint high_edge;
      longint done_edge;
      logic [31:0] data;
      bit error;
      string what;
      low_edges = 1 + k % 4;
      what = $sformatf("reset %0d (rst_n low for %0d edges)", k, low_edges);
      dirty_registers(k);
      if (k % 2 == 1) run_clean_experiments(1, 12, 0.01);
      wait_outputs();
      @(posedge clk);

      if (beats) begin
        det_row_t rows_x[$];
        det_row_t rows_z[$];
        bit offered_early;
        bit taken_early;
        noise_rounds(experiment_seed(32'h400 + k), 12, 0.01, 0.01, rows_x, rows_z);
        u_source.offer_from = cycle_count + longint'(low_edges) + (second ? 2 : 1);
        push_rows(rows_x, rows_z, 0, 11, 1'b1);
        reset_for(low_edges, high_edge);

        // Edge H samples rst_n high and ends the first cycle with it high
        @(posedge clk);
        if (cycle_count != high_edge) fail("reset release: edge count");
        offered_early = s_axis_tvalid;
        taken_early = s_axis_tvalid && s_axis_tready;
        @(posedge clk);
        if (second && offered_early) fail($sformatf("%s: beat offered in the first cycle with rst_n high", what));
        if (!second && !offered_early) fail($sformatf("%s: no beat offered in the first cycle with rst_n high", what));
        if (taken_early) fail($sformatf("%s: beat taken in the first cycle with rst_n high", what));
        if (!(s_axis_tvalid && s_axis_tready) || u_source.first_accept_cycle != high_edge + 1) begin
          fail($sformatf("%s: beat offered from cycle %0d taken at cycle %0d, expected %0d", what,
                         u_source.offer_from, u_source.first_accept_cycle, high_edge + 1));
        end
        u_source.offer_from = -1;
        wait_outputs();
        if (trailers[$].status != 32'd12 || trailers[$].records != 12) begin
          fail($sformatf("%s: experiment after the reset ends with trailer status %h after %0d records",
                         what, trailers[$].status, trailers[$].records));
        end
      end else begin
        logic [7:0] address;
        logic [31:0] expected;
        bit write_first;
        bit expected_error;
        write_first = 1'b0;
        expected_error = 1'b0;
        case (k)
          0: begin address = REG_CTRL; expected = CTRL_RESET; end
          1: begin address = REG_ERR_FLAGS; expected = 32'd0; end
          2: begin address = REG_ERR_ENABLE; expected = 32'd0; end
          3: begin address = REG_ROUNDS; expected = 32'd0; end
          4: begin address = 8'h40; expected = 32'd0; expected_error = 1'b1; end
          5: begin address = REG_CTRL; expected = 32'h0000_0015; write_first = 1'b1; end
          6: begin address = REG_STATUS; expected = 32'd0; end
          default: begin address = REG_ID; expected = ID_VALUE; end
        endcase
        reset_for(low_edges, high_edge);
        if (second) @(posedge clk);
        u_apb.access_now(write_first, address, expected, 4'hF, data, error);
        done_edge = cycle_count;
        if (done_edge != high_edge + 2 || u_apb.last_wait_states != (second ? 0 : 1)) begin
          fail($sformatf("%s: access to %h with its setup phase in cycle %0d completed at %0d after %0d wait states",
                         what, address, u_apb.last_setup_cycle, done_edge, u_apb.last_wait_states));
        end
        if (error != expected_error || (!write_first && data != expected)) begin
          fail($sformatf("%s: first access reads %h with PSLVERR %0d, expected %h and %0d", what,
                         address, data, error, expected, expected_error));
        end
        if (write_first) begin
          expect_reg(REG_CTRL, expected, $sformatf("%s: CTRL written by the first access", what));
          write_cfg(default_cfg());
        end
        check_reset_registers(what);
      end
    end
    u_sink.stall_percent = stall_percent;
    u_sink.stall_window = stall_window;
    finish_test();
  endtask

  // A read whose access phase ends at the first edge that samples rst_n low is taken as normal
  task automatic test_reset_read_at_edge();
    logic [31:0] data;
    bit error;
    check_final_syndrome = 1'b0;
    for (int k = 0; k < 4; k++) begin
      cfg_t cfg;
      cfg = '{weight_space: 2'(k), weight_time: 2'(3 - k), weight_bound: 2'd1, predecoder_en: 1'(k)};
      write_cfg(cfg);
      @(posedge clk);
      fork
        u_apb.access_now(1'b0, REG_CTRL, 32'd0, 4'd0, data, error);
        begin
          @(posedge clk);
          rst_n <= 1'b0;
        end
      join
      if (error || data != cfg_to_ctrl(cfg) || u_apb.last_wait_states != 0) begin
        fail($sformatf("read of CTRL ending at the first edge of reset: %h, PSLVERR %0d, %0d wait states, expected %h",
                       data, error, u_apb.last_wait_states, cfg_to_ctrl(cfg)));
      end
      wait_cycles(k);
      rst_n <= 1'b1;
      @(posedge clk);
      @(posedge clk);
      check_reset_registers($sformatf("after reset %0d", k));
    end
    run_clean_experiments(1, 12, 0.01);
    finish_test();
  endtask

  // One-cycle resets through the decode of a window

  int    pulse_runs;
  int    pulse_toggling;
  int    pulse_phases[string];
  string decode_phase;

  // Phase of the basis decode in the cycle before each edge, taken from the scheduler's pulses
  initial begin
    bit reset_seen;
    decode_phase = "idle";
    reset_seen = 1'b1;
    forever begin
      @(posedge clk);
      if (reset_seen) begin
        decode_phase = "idle";
      end else if (dut.ctrl.basis_start || dut.ctrl.extract_start) begin
        decode_phase = "extraction";
      end else if (dut.ctrl.scan_start) begin
        decode_phase = "scan";
      end else if (dut.ctrl.drain_start) begin
        decode_phase = "drain";
      end else if (dut.ctrl.drain_done && dut.ctrl.active_clusters == '0) begin
        decode_phase = "peel";
      end else if (dut.ctrl.basis_finish || dut.ctrl.basis_abort) begin
        decode_phase = "idle";
      end
      reset_seen = !rst_n;
    end
  end

  // rst_n low at exactly one edge R. A beat can still be taken at R, so the source is emptied at
  // R + 1, the edge at which the units are reset.
  task automatic reset_pulse(output bit toggle_after);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    toggle_after = dut.toggle_bus.valid;
    u_source.flush();
    reset_release_cycle = cycle_count;
  endtask

  // The same 33-round experiment each time, up to the first basis start of its window 0
  task automatic start_pulse_window(output longint handoffs_before);
    longint start;
    handoffs_before = dut.u_tb_monitor.handoffs;
    send_noise_experiment(experiment_seed(32'h500), 33, p_data, q_measure);
    start = cycle_count;
    do begin
      @(posedge clk);
      if (cycle_count - start > 200_000) fail("window 0 never started");
    end while (!dut.ctrl.basis_start);
  endtask

  // After the pulse the store is empty and nothing is left to send, the registers hold their
  // reset values, and the next experiment matches the model
  task automatic pulse_and_check(string what);
    bit toggle_after;
    if (!pulse_phases.exists(decode_phase)) pulse_phases[decode_phase] = 0;
    pulse_phases[decode_phase]++;
    reset_pulse(toggle_after);
    @(posedge clk);
    if (!s_axis_tready || m_axis_tvalid || irq) begin
      fail($sformatf("%s: s_axis_tready %0d m_axis_tvalid %0d irq %0d in the cycle after the reset",
                     what, s_axis_tready, m_axis_tvalid, irq));
    end
    pulse_runs++;
    if (toggle_after) pulse_toggling++;
    check_reset_registers(what);
    check_after_reset(1, 33);
  endtask

  // Offsets every few cycles from the start of window 0 until past its hand-off, then the ends
  // of its two bases and right after every third correction toggle, where the commit unit is busy
  task automatic test_reset_pulse();
    string phases[4] = '{"extraction", "scan", "drain", "peel"};
    string counts;
    int offset;
    int nth;
    bit past_window;
    check_final_syndrome = 1'b1;
    pulse_runs = 0;
    pulse_toggling = 0;

    offset = 0;
    past_window = 1'b0;
    while (!past_window) begin
      longint handoffs_before;
      start_pulse_window(handoffs_before);
      wait_cycles(offset);
      past_window = dut.u_tb_monitor.handoffs > handoffs_before;
      pulse_and_check($sformatf("reset %0d cycles into window 0", offset));
      offset += 7;
    end

    // The ends of both bases, where the commit unit applies the basis's frame, flips and carry
    for (int k = 0; k < 8; k++) begin
      longint handoffs_before;
      int ends;
      start_pulse_window(handoffs_before);
      ends = 0;
      while (ends <= k / 4) begin
        @(posedge clk);
        if (dut.ctrl.drain_done && dut.ctrl.active_clusters == '0) ends++;
        if (dut.u_tb_monitor.handoffs != handoffs_before) fail("window 0 handed off early");
      end
      wait_cycles(k % 4);
      pulse_and_check($sformatf("reset %0d cycles after the last drain of basis %0d", k % 4,
                                k / 4));
    end

    nth = 1;
    forever begin
      longint handoffs_before;
      int seen;
      start_pulse_window(handoffs_before);
      seen = 0;
      while (seen < nth && dut.u_tb_monitor.handoffs == handoffs_before) begin
        @(posedge clk);
        if (dut.toggle_bus.valid) seen++;
      end
      if (seen < nth) begin
        wait_outputs();
        break;
      end
      wait_cycles(nth % 2);
      pulse_and_check($sformatf("reset at toggle %0d of window 0", nth));
      nth += 3;
    end

    // Every phase must have met a reset, and some reset a toggle in flight to the commit unit
    counts = "";
    foreach (pulse_phases[name]) begin
      counts = {counts, $sformatf(", %0d in %s", pulse_phases[name], name)};
    end
    $display("%0d one-cycle resets%s, %0d with a toggle in the cycle after", pulse_runs, counts,
             pulse_toggling);
    foreach (phases[k]) begin
      if (!pulse_phases.exists(phases[k])) begin
        fail($sformatf("no one-cycle reset in phase %s", phases[k]));
      end
    end
    if (pulse_toggling == 0) fail("no one-cycle reset met a correction toggle");
    finish_test();
  endtask

  // Register tests

  task automatic test_regs_map();
    logic [31:0] data;
    bit error;
    logic [7:0] unmapped[6];
    logic [7:0] read_only[3];
    cfg_t first_cfg;
    cfg_t second_cfg;
    check_final_syndrome = 1'b1;
    check_reset_registers("out of reset");

    // Address bits 1:0 are ignored
    for (int k = 1; k < 4; k++) begin
      u_apb.access(1'b0, REG_ID | 8'(k), 32'd0, 4'd0, data, error);
      if (error || data != ID_VALUE) fail($sformatf("read of ID at offset %0d gave %h", k, data));
    end

    // Read-only registers ignore writes
    read_only = '{REG_ID, REG_STATUS, REG_LATENCY_LAST};
    foreach (read_only[k]) begin
      u_apb.access(1'b1, read_only[k], 32'hFFFF_FFFF, 4'hF, data, error);
      if (error) fail($sformatf("PSLVERR on a write to read-only %h", read_only[k]));
    end
    expect_reg(REG_ID, ID_VALUE, "ID after a write");
    expect_reg(REG_STATUS, 32'd0, "STATUS after a write");
    expect_reg(REG_LATENCY_LAST, 32'd0, "LATENCY_LAST after a write");

    // CTRL byte lanes and fields
    u_apb.write(REG_CTRL, 32'd0, 4'b0001);
    expect_reg(REG_CTRL, 32'h100, "CTRL with lane 0 cleared");
    u_apb.write(REG_CTRL, 32'd0, 4'b0010);
    expect_reg(REG_CTRL, 32'h000, "CTRL with lane 1 cleared");
    u_apb.write(REG_CTRL, 32'hFFFF_FFFF, 4'b1100);
    expect_reg(REG_CTRL, 32'h000, "CTRL after a write to lanes 2 and 3");
    u_apb.write(REG_CTRL, 32'hFFFF_FFFF, 4'b0001);
    expect_reg(REG_CTRL, 32'h03F, "CTRL with lane 0 set");
    u_apb.write(REG_CTRL, 32'hFFFF_FFFF, 4'b0010);
    expect_reg(REG_CTRL, 32'h13F, "CTRL with lane 1 set");
    for (int field = 0; field < 3; field++) begin
      for (int value = 0; value < 4; value++) begin
        u_apb.write(REG_CTRL, 32'(value) << (2 * field));
        expect_reg(REG_CTRL, 32'(value) << (2 * field), "CTRL weight field");
      end
    end
    u_apb.write(REG_CTRL, 32'hFFFF_FFC0);
    expect_reg(REG_CTRL, 32'h100, "CTRL PRED_EN alone");
    write_cfg(default_cfg());

    // ERR_ENABLE and ERR_FLAGS
    u_apb.write(REG_ERR_ENABLE, 32'hFFFF_FFFF);
    expect_reg(REG_ERR_ENABLE, 32'hF, "ERR_ENABLE all set");
    u_apb.write(REG_ERR_ENABLE, 32'd0, 4'b0000);
    expect_reg(REG_ERR_ENABLE, 32'hF, "ERR_ENABLE after a write with no lanes");
    u_apb.write(REG_ERR_ENABLE, 32'h5);
    expect_reg(REG_ERR_ENABLE, 32'h5, "ERR_ENABLE pattern");
    u_apb.write(REG_ERR_ENABLE, 32'd0);
    u_apb.write(REG_ERR_FLAGS, 32'hFFFF_FFFF);
    expect_reg(REG_ERR_FLAGS, 32'd0, "ERR_FLAGS after writing ones with nothing set");
    if (irq) fail("irq high with no flag");

    // Unmapped addresses answer with PSLVERR and zero data and change nothing
    unmapped = '{8'h38, 8'h3C, 8'h40, 8'h7C, 8'h80, 8'hFC};
    foreach (unmapped[k]) begin
      u_apb.access(1'b0, unmapped[k], 32'd0, 4'd0, data, error);
      if (!error || data != 32'd0) begin
        fail($sformatf("read of unmapped %h: PSLVERR %0d data %h", unmapped[k], error, data));
      end
      u_apb.access(1'b1, unmapped[k], 32'hFFFF_FFFF, 4'hF, data, error);
      if (!error) fail($sformatf("write to unmapped %h without PSLVERR", unmapped[k]));
    end
    expect_reg(REG_CTRL, CTRL_RESET, "CTRL after unmapped writes");
    expect_reg(REG_ERR_ENABLE, 32'd0, "ERR_ENABLE after unmapped writes");
    expect_reg(REG_ERR_FLAGS, 32'd0, "ERR_FLAGS after unmapped writes");

    // Configurations reach the decoder (a field of 0 grows like 1)
    first_cfg = '{weight_space: 2'd1, weight_time: 2'd3, weight_bound: 2'd2, predecoder_en: 1'b0};
    second_cfg = '{weight_space: 2'd0, weight_time: 2'd0, weight_bound: 2'd0, predecoder_en: 1'b1};
    write_cfg(first_cfg);
    run_clean_experiments(1, 33, 0.01);
    wait_idle();
    write_cfg(second_cfg);
    run_clean_experiments(1, 22, 0.01);
    foreach (dut.u_tb_monitor.windows[k]) begin
      cfg_t expected;
      expected = (k < 2) ? first_cfg : second_cfg;
      if (dut.u_tb_monitor.windows[k].cfg != expected) begin
        fail($sformatf("window %0d decoded with %s, CTRL held %s", k,
                       cfg_name(dut.u_tb_monitor.windows[k].cfg), cfg_name(expected)));
      end
    end
    finish_test();
  endtask

  task automatic test_regs_status();
    det_row_t rows_x[$];
    det_row_t rows_z[$];
    int latency_last;
    int latency_max;
    logic [31:0] value;
    logic [7:0] counters[4];
    check_final_syndrome = 1'b1;
    expect_reg(REG_STATUS, 32'd0, "idle");

    // Five rounds of an open experiment
    noise_rounds(experiment_seed(0), 33, 0.01, 0.01, rows_x, rows_z);
    push_rows(rows_x, rows_z, 0, 4, 1'b1);
    wait_accepted_rounds(5);
    wait_cycles(40);
    expect_reg(REG_STATUS, 32'h0000_0502, "five rounds of an open experiment");
    expect_reg(REG_BACKLOG_HWM, 32'd5, "backlog mark with five rounds held");
    expect_reg(REG_ROUNDS, 32'd5, "five rounds stored");
    expect_reg(REG_WINDOWS, 32'd0, "no window yet");
    u_apb.write(REG_BACKLOG_HWM, 32'd0);
    expect_reg(REG_BACKLOG_HWM, 32'd5, "backlog mark cleared to the current backlog");

    // Rest of the experiment
    push_rows(rows_x, rows_z, 5, 32, 1'b1);
    wait_idle();
    expect_reg(REG_STATUS, 32'd0, "idle after the experiment");
    expect_reg(REG_ROUNDS, 32'd33, "33 rounds stored");
    expect_reg(REG_WINDOWS, 32'd2, "two windows");
    u_apb.read(REG_BACKLOG_HWM, value);
    if (value < 32'd22 || value > 32'd33) fail($sformatf("BACKLOG_HWM %0d after 33 rounds", value));
    latency_last = dut.u_tb_monitor.windows[$].latency;
    latency_max = (dut.u_tb_monitor.windows[0].latency > latency_last) ?
        dut.u_tb_monitor.windows[0].latency : latency_last;
    expect_reg(REG_LATENCY_LAST, 32'(latency_last), "latency of the last window");
    expect_reg(REG_LATENCY_HWM, 32'(latency_max), "longest latency");

    // Read-clear registers, whatever the byte lanes
    u_apb.write(REG_LATENCY_HWM, 32'd0, 4'b0000);
    expect_reg(REG_LATENCY_HWM, 32'(latency_last), "latency mark cleared to the latest latency");
    u_apb.write(REG_ROUNDS, 32'hFFFF_FFFF, 4'b0000);
    expect_reg(REG_ROUNDS, 32'd0, "ROUNDS cleared");
    u_apb.write(REG_WINDOWS, 32'd0);
    expect_reg(REG_WINDOWS, 32'd0, "WINDOWS cleared");
    u_apb.write(REG_BACKLOG_HWM, 32'd0);
    expect_reg(REG_BACKLOG_HWM, 32'd0, "backlog mark cleared while idle");
    counters = '{REG_OVERFLOWS, REG_FRAMING_ERRS, REG_SEQUENCE_ERRS, REG_CAPACITY_ERRS};
    foreach (counters[k]) begin
      u_apb.write(counters[k], 32'hFFFF_FFFF);
      expect_reg(counters[k], 32'd0, "error counter after a clear");
    end

    // Counting resumes from zero
    run_clean_experiments(1, 12, 0.01);
    wait_idle();
    expect_reg(REG_ROUNDS, 32'd12, "rounds after the clear");
    expect_reg(REG_WINDOWS, 32'd1, "windows after the clear");
    latency_max = (dut.u_tb_monitor.windows[$].latency > latency_last) ?
        dut.u_tb_monitor.windows[$].latency : latency_last;
    expect_reg(REG_LATENCY_LAST, 32'(dut.u_tb_monitor.windows[$].latency), "latest latency");
    expect_reg(REG_LATENCY_HWM, 32'(latency_max), "latency mark after the clear");
    finish_test();
  endtask

  // irq is expected one cycle after the register that changes it
  task automatic check_irq_follows(bit expected, string what);
    longint access_cycle;
    access_cycle = u_apb.last_access_cycle;
    if (cycle_count != access_cycle) fail("irq check must follow the access directly");
    @(posedge clk);
    if (irq != !expected) fail($sformatf("%s: irq changed in the cycle of the register write", what));
    @(posedge clk);
    if (irq != expected) fail($sformatf("%s: irq %0d one cycle after the register, expected %0d",
                                        what, irq, expected));
  endtask

  task automatic wait_irq(bit expected, string what);
    longint start;
    start = cycle_count;
    while (irq != expected) begin
      @(posedge clk);
      if (cycle_count - start > 200_000) fail($sformatf("%s: irq never went to %0d", what, expected));
    end
  endtask

  task automatic test_regs_irq();
    det_row_t rows_x[$];
    det_row_t rows_z[$];
    logic [31:0] flags;
    check_final_syndrome = 1'b0;
    noise_rounds(experiment_seed(0), 30, 0.01, 0.01, rows_x, rows_z);

    // A flag with its enable clear leaves irq low
    u_source.push_round(rows_x[0], rows_z[0], 1'b0, 1'b0, 1'b1, 1'b0);
    wait_outputs();
    wait_cycles(50);
    expect_reg(REG_ERR_FLAGS, 32'h4, "sequence flag");
    if (irq) fail("irq high with ERR_ENABLE clear");

    // Enable, then clear the flag
    u_apb.write(REG_ERR_ENABLE, 32'h4);
    check_irq_follows(1'b1, "sequence enable set");
    u_apb.write(REG_ERR_FLAGS, 32'h4);
    check_irq_follows(1'b0, "sequence flag cleared");

    // A W1C write without the byte lane leaves the flag
    u_apb.write(REG_ERR_ENABLE, 32'h2);
    push_rows(rows_x, rows_z, 0, 4, 1'b0);
    push_malformed(rows_x[5], rows_z[5], 2, 1'b1, 2'b00);
    wait_irq(1'b1, "framing error enabled");
    expect_reg(REG_ERR_FLAGS, 32'h2, "framing flag");
    u_apb.write(REG_ERR_FLAGS, 32'h2, 4'b0000);
    expect_reg(REG_ERR_FLAGS, 32'h2, "framing flag after a write with no lanes");
    if (!irq) fail("irq dropped without the flag being cleared");
    u_apb.write(REG_ERR_FLAGS, 32'h2, 4'b0001);
    check_irq_follows(1'b0, "framing flag cleared");

    // Dropping the enable with the flag set
    push_malformed(rows_x[6], rows_z[6], 4, 1'b0, 2'b00);
    push_rows(rows_x, rows_z, 7, 29, 1'b1);
    wait_irq(1'b1, "second framing error");
    u_apb.write(REG_ERR_ENABLE, 32'h0);
    check_irq_follows(1'b0, "framing enable cleared");
    wait_outputs();
    u_apb.write(REG_ERR_FLAGS, 32'hF);

    // Overflow reaches irq
    u_apb.write(REG_ERR_ENABLE, 32'h1);
    u_sink.stall = 1'b1;
    for (int e = 0; e < 40; e++) send_noise_experiment(experiment_seed(10 + e), 1, 0.01, 0.01);
    wait_irq(1'b1, "overflow enabled");
    u_apb.read(REG_ERR_FLAGS, flags);
    if (!flags[FLAG_OVERFLOW]) fail($sformatf("irq high with ERR_FLAGS %h", flags));
    u_sink.stall = 1'b0;
    wait_idle();
    u_apb.write(REG_ERR_FLAGS, 32'h1);
    check_irq_follows(1'b0, "overflow flag cleared");
    finish_test();
  endtask

  // Edge that takes the first beat of a stray round, and the edge of its sequence event
  task automatic wait_stray_round(output longint first_beat, output longint event_edge);
    longint start;
    start = cycle_count;
    first_beat = -1;
    event_edge = -1;
    while (event_edge < 0) begin
      @(posedge clk);
      if (s_axis_tvalid && s_axis_tready && first_beat < 0) first_beat = cycle_count;
      if (dut.sequence_event && first_beat >= 0) event_edge = cycle_count;
      if (cycle_count - start > 1000) fail("stray round gave no sequence event");
    end
  endtask

  // A write that lands in the cycle of the sequence event of a stray round. The beats go back to
  // back, so the event keeps its distance from the first beat.
  task automatic write_on_sequence_event(logic [7:0] address, logic [31:0] value, int delay);
    longint start;
    logic [31:0] unused_data;
    bit unused_error;
    start = cycle_count;
    do begin
      @(posedge clk);
      if (cycle_count - start > 1000) fail("stray round never sent");
    end while (!(s_axis_tvalid && s_axis_tready));
    wait_cycles(delay - 2);
    u_apb.access_now(1'b1, address, value, 4'hF, unused_data, unused_error);
    wait_cycles(4);
    if (last_sequence_event != u_apb.last_access_cycle) begin
      fail($sformatf("write at cycle %0d missed the sequence event at cycle %0d",
                     u_apb.last_access_cycle, last_sequence_event));
    end
  endtask

  task automatic test_regs_same_cycle();
    det_row_t rows_x[$];
    det_row_t rows_z[$];
    longint first_beat;
    longint event_edge;
    int delay;
    check_final_syndrome = 1'b1;
    noise_rounds(experiment_seed(0), 3, 0.01, 0.01, rows_x, rows_z);

    // Delay from a stray round's first beat to its sequence event
    u_source.push_round(rows_x[0], rows_z[0], 1'b0, 1'b0, 1'b1, 1'b0);
    wait_stray_round(first_beat, event_edge);
    delay = int'(event_edge - first_beat);
    $display("sequence event %0d cycles after the stray round's first beat", delay);
    if (delay < 2) fail("the sequence event comes too soon after the beat to place a write on it");
    u_apb.write(REG_ERR_FLAGS, 32'h4);
    u_apb.write(REG_SEQUENCE_ERRS, 32'd0);
    expect_reg(REG_ERR_FLAGS, 32'd0, "flags cleared");
    expect_reg(REG_SEQUENCE_ERRS, 32'd0, "counter cleared");

    // A flag set by an event and cleared in the same cycle stays set
    u_source.push_round(rows_x[1], rows_z[1], 1'b0, 1'b0, 1'b1, 1'b0);
    write_on_sequence_event(REG_ERR_FLAGS, 32'h4, delay);
    expect_reg(REG_ERR_FLAGS, 32'h4, "flag cleared in the cycle of its event");
    expect_reg(REG_SEQUENCE_ERRS, 32'd1, "counter after the second stray round");

    // A counter written in the cycle of an event reads 1
    u_source.push_round(rows_x[2], rows_z[2], 1'b0, 1'b0, 1'b1, 1'b0);
    write_on_sequence_event(REG_SEQUENCE_ERRS, 32'd0, delay);
    expect_reg(REG_SEQUENCE_ERRS, 32'd1, "counter cleared in the cycle of an event");

    u_apb.write(REG_ERR_FLAGS, 32'hF);
    run_clean_experiments(1, 12, 0.01);
    finish_test();
  endtask

  // Transfers back to back, each setup phase right after the previous access phase with PSEL
  // held high. Every cycle is printed, so that a failure shows the handshake.
  bit tracing;

  task automatic test_regs_back_to_back();
    logic [31:0] data;
    bit error;
    logic [7:0] addresses[6];
    logic [31:0] expected[6];
    bit writes[6];
    check_final_syndrome = 1'b1;
    addresses = '{REG_ID, REG_CTRL, REG_ERR_ENABLE, REG_ERR_ENABLE, REG_CTRL, 8'h40};
    writes = '{1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0};
    expected = '{ID_VALUE, CTRL_RESET, 32'h5, 32'h5, 32'h0000_0117, 32'd0};
    tracing = 1'b1;
    fork
      while (tracing) begin
        @(posedge clk);
        $display("cycle %0d: psel %0d penable %0d pwrite %0d paddr %h pready %0d pslverr %0d prdata %h",
                 cycle_count, psel, penable, pwrite, paddr, pready, pslverr, prdata);
      end
    join_none
    @(posedge clk);
    foreach (addresses[k]) begin
      u_apb.access_now(writes[k], addresses[k], expected[k], 4'hF, data, error);
      if (error != (addresses[k] == 8'h40) || (!writes[k] && data != expected[k])) begin
        fail($sformatf("back-to-back access %0d to %h: data %h PSLVERR %0d, expected %h", k, addresses[k],
                       data, error, expected[k]));
      end
    end
    wait_cycles(2);
    tracing = 1'b0;
    expect_reg(REG_CTRL, 32'h0000_0117, "CTRL after the back-to-back write");
    apply_model_cfg('{weight_space: 2'd3, weight_time: 2'd1, weight_bound: 2'd1, predecoder_en: 1'b1});
    run_clean_experiments(1, 12, 0.01);
    finish_test();
  endtask

  task automatic test_regs_ctrl_midwindow();
    det_row_t rows_x[$];
    det_row_t rows_z[$];
    cfg_t first_cfg;
    cfg_t second_cfg;
    logic [31:0] status;
    longint start;
    check_final_syndrome = 1'b1;
    first_cfg = default_cfg();
    second_cfg = '{weight_space: 2'd1, weight_time: 2'd3, weight_bound: 2'd1, predecoder_en: 1'b0};
    noise_rounds(experiment_seed(0), 44, 0.01, 0.01, rows_x, rows_z);

    push_rows(rows_x, rows_z, 0, 21, 1'b1);
    start = cycle_count;
    while (!dut.ctrl.basis_start) begin
      @(posedge clk);
      if (cycle_count - start > 100_000) fail("window 0 never started");
    end
    wait_cycles(int'(next_random(stimulus_state) % 40));
    u_apb.read(REG_STATUS, status);
    if (!status[0]) fail($sformatf("STATUS %h not busy while window 0 decodes", status));

    // The model has decoded window 0 already, and window 1's trigger is not sent yet
    write_cfg(second_cfg);
    if (dut.u_tb_monitor.handoffs != 0) fail("window 0 finished before the CTRL write");
    push_rows(rows_x, rows_z, 22, 43, 1'b1);
    wait_outputs();
    if (dut.u_tb_monitor.windows.size() != 3) fail("expected three windows");
    if (dut.u_tb_monitor.windows[0].cfg != first_cfg) begin
      fail($sformatf("window 0 decoded with %s", cfg_name(dut.u_tb_monitor.windows[0].cfg)));
    end
    for (int k = 1; k < 3; k++) begin
      if (dut.u_tb_monitor.windows[k].cfg != second_cfg) begin
        fail($sformatf("window %0d decoded with %s", k, cfg_name(dut.u_tb_monitor.windows[k].cfg)));
      end
    end
    finish_test();
  endtask

  // Register reads placed on the events of their sources. A read returns the value held in its
  // setup cycle, so an event in the setup or the access cycle is seen only by the next read.

  typedef struct {
    logic [7:0]  address;
    longint      setup;
    logic [31:0] value;
  } sample_read_t;

  typedef struct {
    longint cycle;
    bit     first;
    bit     last;
  } sample_store_t;

  // A window cannot be decoded, and its rounds released, within this many cycles of its trigger
  localparam int RELEASE_MARGIN = 8;

  bit            sample_on;
  bit            sample_stop;
  sample_store_t sample_stores[$];
  longint        sample_triggers[$];
  longint        sample_handoffs[$];
  int            sample_latencies[$];
  longint        sample_overflows[$];
  longint        sample_framing[$];
  longint        sample_sequence[$];
  longint        sample_capacity[$];
  sample_read_t  sample_log[$];
  int            setup_hits[string];
  int            access_hits[string];

  // Event cycles as the registers take them. Overflow and framing events are placed from the
  // input port, one cycle after their beat. Stores, hand-offs, sequence errors and aborts show at
  // no port, so they are taken from the round link, the hand-off link, ingest and the scheduler.
  initial begin
    bit rst_n_before;
    int beat_position;
    bit discarding;
    longint experiment_round;
    rst_n_before = 1'b0;
    sample_on = 1'b0;
    sample_stop = 1'b0;
    forever begin
      bit units_reset;
      bit framing;
      @(posedge clk);
      units_reset = !rst_n_before;
      rst_n_before = rst_n;
      if (units_reset) begin
        beat_position = 0;
        discarding = 1'b0;
        experiment_round = 0;
        continue;
      end

      // Framing by the rules of the interface specification
      framing = 1'b0;
      if (s_axis_tvalid && s_axis_tready) begin
        if (discarding) begin
          if (s_axis_tlast) discarding = 1'b0;
        end else if (s_axis_tlast && beat_position < 3) begin
          framing = 1'b1;
          beat_position = 0;
        end else if (beat_position == 3) begin
          framing = !s_axis_tlast;
          discarding = !s_axis_tlast;
          beat_position = 0;
        end else begin
          beat_position++;
        end
      end

      // Triggers as in the window monitor
      if (dut.round_bus.valid && dut.round_bus.ready) begin
        experiment_round = dut.round_bus.first ? 0 : experiment_round + 1;
        if (sample_on) begin
          sample_stores.push_back('{cycle: cycle_count, first: dut.round_bus.first,
                                    last: dut.round_bus.last});
          if (dut.round_bus.last || (experiment_round >= 21 && (experiment_round - 21) % 11 == 0)) begin
            sample_triggers.push_back(cycle_count);
          end
        end
      end
      if (!sample_on) continue;

      if (framing) sample_framing.push_back(cycle_count + 1);
      if (s_axis_tvalid && !s_axis_tready) sample_overflows.push_back(cycle_count + 1);
      if (dut.handoff.valid && dut.handoff.ready) begin
        if (sample_handoffs.size() >= sample_triggers.size()) fail("window handed off before its trigger round");
        sample_latencies.push_back(int'(cycle_count - sample_triggers[sample_handoffs.size()]));
        sample_handoffs.push_back(cycle_count);
      end
      if (dut.sequence_event) sample_sequence.push_back(cycle_count);
      if (dut.ctrl.basis_abort) sample_capacity.push_back(cycle_count);
    end
  end

  function automatic void sample_clear();
    sample_stores.delete();
    sample_triggers.delete();
    sample_handoffs.delete();
    sample_latencies.delete();
    sample_overflows.delete();
    sample_framing.delete();
    sample_sequence.delete();
    sample_capacity.delete();
    sample_log.delete();
  endfunction

  function automatic int events_before(ref longint cycles[$], input longint cycle);
    int count;
    count = 0;
    foreach (cycles[k]) if (cycles[k] < cycle) count++;
    return count;
  endfunction

  function automatic int stores_before(longint cycle);
    int count;
    count = 0;
    foreach (sample_stores[k]) if (sample_stores[k].cycle < cycle) count++;
    return count;
  endfunction

  // Value held in cycle c, counted from a reset just before the sampling began. LATENCY_LAST
  // takes a hand-off at its own edge, and WINDOWS and LATENCY_HWM one cycle later. BACKLOG_HWM
  // takes the backlog one cycle after STATUS shows it.
  function automatic logic [31:0] sample_value(logic [7:0] address, longint c);
    logic [31:0] value;
    value = '0;
    case (address)
      REG_STATUS: begin
        int waiting;
        bit open;
        open = 1'b0;
        foreach (sample_stores[k]) begin
          if (sample_stores[k].cycle >= c) break;
          if (sample_stores[k].first) open = 1'b1;
          if (sample_stores[k].last) open = 1'b0;
        end
        waiting = events_before(sample_triggers, c) - events_before(sample_handoffs, c);
        value = {12'd0, 4'(waiting), 1'b0, 7'(stores_before(c)), 6'd0, open, waiting != 0};
      end
      REG_ERR_FLAGS: begin
        value[FLAG_OVERFLOW] = events_before(sample_overflows, c) != 0;
        value[FLAG_FRAMING] = events_before(sample_framing, c) != 0;
        value[FLAG_SEQUENCE] = events_before(sample_sequence, c) != 0;
        value[FLAG_CAPACITY] = events_before(sample_capacity, c) != 0;
      end
      REG_BACKLOG_HWM: value = 32'(stores_before(c - 1));
      REG_LATENCY_HWM: begin
        foreach (sample_handoffs[k]) begin
          if (sample_handoffs[k] < c - 1 && sample_latencies[k] > int'(value)) value = 32'(sample_latencies[k]);
        end
      end
      REG_LATENCY_LAST: begin
        foreach (sample_handoffs[k]) if (sample_handoffs[k] < c) value = 32'(sample_latencies[k]);
      end
      REG_ROUNDS: value = 32'(stores_before(c));
      REG_WINDOWS: value = 32'(events_before(sample_handoffs, c - 1));
      REG_OVERFLOWS: value = 32'(events_before(sample_overflows, c));
      REG_FRAMING_ERRS: value = 32'(events_before(sample_framing, c));
      REG_SEQUENCE_ERRS: value = 32'(events_before(sample_sequence, c));
      REG_CAPACITY_ERRS: value = 32'(events_before(sample_capacity, c));
      default: fail($sformatf("no sampling rule for register %h", address));
    endcase
    return value;
  endfunction

  // The backlog is known only while no window can have released rounds
  function automatic logic [31:0] sample_mask(logic [7:0] address, longint c);
    bit released;
    released = sample_triggers.size() != 0 && c + 2 > sample_triggers[0] + longint'(RELEASE_MARGIN);
    if (address == REG_STATUS && released) return 32'hFFFF_80FF;
    if (address == REG_BACKLOG_HWM && released) fail($sformatf("BACKLOG_HWM read in cycle %0d, after the backlog may have dropped", c));
    return 32'hFFFF_FFFF;
  endfunction

  function automatic string register_name(logic [7:0] address);
    case (address)
      REG_STATUS: return "STATUS";
      REG_ERR_FLAGS: return "ERR_FLAGS";
      REG_BACKLOG_HWM: return "BACKLOG_HWM";
      REG_LATENCY_HWM: return "LATENCY_HWM";
      REG_LATENCY_LAST: return "LATENCY_LAST";
      REG_ROUNDS: return "ROUNDS";
      REG_WINDOWS: return "WINDOWS";
      REG_OVERFLOWS: return "OVERFLOWS";
      REG_FRAMING_ERRS: return "FRAMING_ERRS";
      REG_SEQUENCE_ERRS: return "SEQUENCE_ERRS";
      REG_CAPACITY_ERRS: return "CAPACITY_ERRS";
      default: return $sformatf("%h", address);
    endcase
  endfunction

  // Fields whose changes are counted on their own
  function automatic void sample_fields(logic [7:0] address, ref string names[$], ref logic [31:0] masks[$]);
    names.delete();
    masks.delete();
    case (address)
      REG_STATUS: begin
        names = '{"STATUS busy", "STATUS open", "STATUS backlog", "STATUS windows"};
        masks = '{32'h1, 32'h2, 32'h7F00, 32'hF_0000};
      end
      REG_ERR_FLAGS: begin
        names = '{"ERR_FLAGS overflow", "ERR_FLAGS framing", "ERR_FLAGS sequence", "ERR_FLAGS capacity"};
        masks = '{32'h1, 32'h2, 32'h4, 32'h8};
      end
      default: begin
        names.push_back(register_name(address));
        masks.push_back(32'hFFFF_FFFF);
      end
    endcase
  endfunction

  // Every read against its setup cycle, and the reads that an event just missed. All reads are
  // checked before a failure is reported, with the number that returned the value held one
  // cycle earlier.
  function automatic void sample_check();
    int wrong;
    int one_late;
    string first_wrong;
    wrong = 0;
    one_late = 0;
    first_wrong = "";
    foreach (sample_log[k]) begin
      sample_read_t read;
      logic [31:0] mask;
      logic [31:0] expected;
      string names[$];
      logic [31:0] masks[$];
      read = sample_log[k];
      mask = sample_mask(read.address, read.setup);
      expected = sample_value(read.address, read.setup);
      if ((read.value & mask) != (expected & mask)) begin
        if (wrong == 0) begin
          first_wrong = $sformatf("%s read with its setup phase in cycle %0d returns %h, expected %h (mask %h); cycles %0d to %0d hold %h %h %h %h",
                                  register_name(read.address), read.setup, read.value, expected, mask,
                                  read.setup - 1, read.setup + 2, sample_value(read.address, read.setup - 1),
                                  expected, sample_value(read.address, read.setup + 1),
                                  sample_value(read.address, read.setup + 2));
        end
        wrong++;
        if ((read.value & mask) == (sample_value(read.address, read.setup - 1) & mask)) one_late++;
      end
      sample_fields(read.address, names, masks);
      foreach (masks[f]) begin
        logic [31:0] field;
        field = masks[f] & mask;
        if (field == '0) continue;
        if (!setup_hits.exists(names[f])) begin
          setup_hits[names[f]] = 0;
          access_hits[names[f]] = 0;
        end
        if ((sample_value(read.address, read.setup + 1) & field) != (expected & field)) setup_hits[names[f]]++;
        if ((sample_value(read.address, read.setup + 2) & field) !=
            (sample_value(read.address, read.setup + 1) & field)) access_hits[names[f]]++;
      end
    end
    if (wrong != 0) begin
      fail($sformatf("%0d of %0d reads wrong, %0d of them with the value held one cycle before the setup phase. First: %s",
                     wrong, sample_log.size(), one_late, first_wrong));
    end
    sample_log.delete();
  endfunction

  // The first events of the register's sources, each with the reads around it
  function automatic void sample_report(logic [7:0] address);
    longint cycles[$];
    case (address)
      REG_STATUS, REG_ROUNDS, REG_BACKLOG_HWM: foreach (sample_stores[k]) cycles.push_back(sample_stores[k].cycle);
      REG_WINDOWS, REG_LATENCY_HWM: foreach (sample_handoffs[k]) cycles.push_back(sample_handoffs[k] + 1);
      REG_LATENCY_LAST: cycles = sample_handoffs;
      REG_OVERFLOWS: cycles = sample_overflows;
      REG_FRAMING_ERRS: cycles = sample_framing;
      REG_SEQUENCE_ERRS: cycles = sample_sequence;
      REG_CAPACITY_ERRS: cycles = sample_capacity;
      default: begin
        foreach (sample_overflows[k]) if (k == 0) cycles.push_back(sample_overflows[k]);
        foreach (sample_framing[k]) if (k == 0) cycles.push_back(sample_framing[k]);
        foreach (sample_sequence[k]) if (k == 0) cycles.push_back(sample_sequence[k]);
        foreach (sample_capacity[k]) if (k == 0) cycles.push_back(sample_capacity[k]);
      end
    endcase
    foreach (cycles[k]) begin
      string near;
      if (k == 4) break;
      near = "";
      foreach (sample_log[r]) begin
        if (sample_log[r].setup >= cycles[k] - 3 && sample_log[r].setup <= cycles[k] + 1) begin
          near = {near, $sformatf(" %0d", sample_log[r].setup)};
        end
      end
      $display("  event in cycle %0d, reads with their setup phase in cycles%s", cycles[k], near);
    end
  endfunction

  // Reads back to back, with one or two idle cycles now and then to move their phase
  task automatic sample_reads(logic [7:0] address);
    while (!sample_stop && !(address == REG_BACKLOG_HWM && sample_triggers.size() != 0)) begin
      logic [31:0] value;
      bit error;
      int idle;
      idle = int'(next_random(stimulus_state) % 5);
      repeat ((idle < 3) ? 0 : idle - 2) @(posedge clk);
      u_apb.access_now(1'b0, address, 32'd0, 4'd0, value, error);
      if (error) fail($sformatf("PSLVERR on a read of %s", register_name(address)));
      sample_log.push_back('{address: address, setup: u_apb.last_setup_cycle, value: value});
    end
  endtask

  task automatic sample_stimulus(int run);
    det_row_t rows_x[$];
    det_row_t rows_z[$];
    longint start;
    case (variant)
      "rounds", "backlog", "windows": begin
        send_noise_experiment(experiment_seed(run), 44, 0.01, 0.01);
        wait_outputs();
      end
      "overflow": begin
        longint waited;
        u_sink.stall = 1'b1;
        for (int e = 0; e < 2; e++) send_noise_experiment(experiment_seed(2 * run + e), 120, 0.01, 0.01);
        waited = u_source.waiting_cycles;
        start = cycle_count;
        while (u_source.waiting_cycles < waited + 200) begin
          @(posedge clk);
          if (cycle_count - start > 200_000) fail("s_axis_tready never dropped with the output stalled");
        end
        sample_stop = 1'b1;
        u_sink.stall = 1'b0;
        wait_outputs();
      end
      "framing": begin
        noise_rounds(experiment_seed(run), 24, 0.01, 0.01, rows_x, rows_z);
        push_rows(rows_x, rows_z, 0, 3, 1'b1);
        push_malformed(rows_x[4], rows_z[4], 1, 1'b1, 2'b00);
        push_rows(rows_x, rows_z, 4, 7, 1'b1);
        push_malformed(rows_x[8], rows_z[8], 2, 1'b1, 2'b00);
        push_rows(rows_x, rows_z, 8, 11, 1'b1);
        push_malformed(rows_x[12], rows_z[12], 3, 1'b1, 2'b00);
        push_rows(rows_x, rows_z, 12, 15, 1'b1);
        push_malformed(rows_x[16], rows_z[16], 4, 1'b0, 2'b00);
        push_rows(rows_x, rows_z, 16, 23, 1'b1);
        wait_outputs();
      end
      "sequence": begin
        noise_rounds(experiment_seed(run), 12, 0.01, 0.01, rows_x, rows_z);
        for (int r = 0; r < 6; r++) u_source.push_round(rows_x[r], rows_z[r], 1'b0, r % 3 == 2, 1'b1, 1'b0);
        push_rows(rows_x, rows_z, 0, 11, 1'b1);
        wait_outputs();
      end
      "capacity": begin
        send_noise_experiment(experiment_seed(run), 22, 0.12, 0.12);
        wait_outputs();
      end
      default: fail($sformatf("sampling variant '%s'", variant));
    endcase
    sample_stop = 1'b1;
  endtask

  task automatic test_regs_sampling();
    logic [7:0] registers[$];
    string goals[$];
    int runs;
    check_final_syndrome = variant != "framing" && variant != "sequence";
    case (variant)
      "rounds": begin
        registers = '{REG_ROUNDS, REG_STATUS};
        goals = '{"ROUNDS", "STATUS busy", "STATUS backlog", "STATUS windows"};
      end
      "backlog": begin
        registers = '{REG_BACKLOG_HWM};
        goals = '{"BACKLOG_HWM"};
      end
      "windows": begin
        registers = '{REG_WINDOWS, REG_LATENCY_LAST, REG_LATENCY_HWM};
        goals = '{"WINDOWS", "LATENCY_LAST", "LATENCY_HWM"};
      end
      "overflow": begin
        registers = '{REG_OVERFLOWS, REG_ERR_FLAGS};
        goals = '{"OVERFLOWS", "ERR_FLAGS overflow"};
      end
      "framing": begin
        registers = '{REG_FRAMING_ERRS, REG_ERR_FLAGS};
        goals = '{"FRAMING_ERRS", "ERR_FLAGS framing"};
      end
      "sequence": begin
        registers = '{REG_SEQUENCE_ERRS, REG_ERR_FLAGS};
        goals = '{"SEQUENCE_ERRS", "ERR_FLAGS sequence"};
      end
      "capacity": begin
        registers = '{REG_CAPACITY_ERRS, REG_ERR_FLAGS};
        goals = '{"CAPACITY_ERRS", "ERR_FLAGS capacity"};
      end
      default: fail($sformatf("sampling variant '%s'", variant));
    endcase

    runs = 0;
    forever begin
      bit met;
      string missing;
      met = runs >= registers.size();
      missing = "";
      foreach (goals[g]) begin
        if (!setup_hits.exists(goals[g]) || setup_hits[goals[g]] == 0 || access_hits[goals[g]] == 0) begin
          met = 1'b0;
          missing = {missing, " ", goals[g]};
        end
      end
      if (met) break;
      if (runs >= 16 * registers.size()) fail($sformatf("after %0d runs no read met a change of%s in its setup or access cycle", runs, missing));

      // Each run starts from reset, which the expected values count from
      apply_reset(4);
      sample_clear();
      sample_on = 1'b1;
      sample_stop = 1'b0;
      @(posedge clk);
      fork
        sample_stimulus(runs);
        sample_reads(registers[runs % registers.size()]);
      join
      wait_cycles(4);
      sample_on = 1'b0;
      $display("run %0d: %0d reads of %s, %0d rounds stored, %0d windows, %0d overflow, %0d framing, %0d sequence and %0d capacity events",
               runs, sample_log.size(), register_name(registers[runs % registers.size()]), sample_stores.size(),
               sample_handoffs.size(), sample_overflows.size(), sample_framing.size(), sample_sequence.size(),
               sample_capacity.size());
      sample_report(registers[runs % registers.size()]);
      sample_check();
      wait_cycles(300);
      runs++;
    end
    foreach (setup_hits[name]) begin
      $display("%-20s %4d reads with a change in their setup cycle, %4d in their access cycle", name,
               setup_hits[name], access_hits[name]);
    end
    finish_test();
  endtask

  // Directed cases

  task automatic test_case();
    ufd_tb_case_file file;
    cfg_t current_cfg;
    check_final_syndrome = 1'b1;
    file = new();
    file.load(case_path);
    current_cfg = default_cfg();
    foreach (file.experiments[e]) begin
      ufd_tb_case_experiment experiment;
      int experiment_index;
      int first_trailer;
      int rounds;
      frame_t injected_x;
      frame_t injected_z;
      trailer_t trailer;
      string where;
      experiment = file.experiments[e];
      rounds = experiment.rounds;
      where = $sformatf("%s experiment at line %0d", case_path, experiment.line);
      if (experiment.cfg != current_cfg) begin
        wait_idle();
        write_cfg(experiment.cfg);
        current_cfg = experiment.cfg;
      end
      experiment_index = int'(dut.u_tb_monitor.experiments_started);
      first_trailer = trailers.size();
      for (int r = 0; r < rounds; r++) begin
        det_row_t row_x;
        det_row_t row_z;
        experiment.outcomes(r, row_x, row_z, injected_x, injected_z);
        u_source.push_round(row_x, row_z, r == 0, r == rounds - 1, next_random(stimulus_state) % 2 == 0,
                            r == rounds - 1);
      end
      wait_outputs();
      if (trailers.size() != first_trailer + 1) fail($sformatf("%s: no single trailer", where));
      trailer = trailers[first_trailer];
      $display("%s: %0d rounds, %0d records, frame X %0d bits, frame Z %0d bits, flips X %0d Z %0d, status %h",
               where, rounds, trailer.records, $countones(trailer.frame_x),
               $countones(trailer.frame_z), trailer.flip_x, trailer.flip_z, trailer.status);

      // The frame must undo the injected errors up to stabilizers
      if (!trailer.status[TRAILER_CAPACITY]) begin
        if (syndrome_of(BASIS_X, trailer.frame_x ^ injected_x) != '0 ||
            syndrome_of(BASIS_Z, trailer.frame_z ^ injected_z) != '0) begin
          fail($sformatf("%s: frame and injected errors differ by more than stabilizers", where));
        end
      end

      foreach (experiment.expects[k]) begin
        case_expect_t item;
        frame_t frame;
        frame_t injected;
        string label;
        item = experiment.expects[k];
        frame = (item.basis == BASIS_X) ? trailer.frame_x : trailer.frame_z;
        injected = (item.basis == BASIS_X) ? injected_x : injected_z;
        label = $sformatf("%s line %0d", case_path, item.line);
        case (item.kind)
          EXPECT_LOGICAL: begin
            bit flip;
            flip = (item.basis == BASIS_X) ? trailer.flip_x : trailer.flip_z;
            if (flip != 1'(item.value)) begin
              fail($sformatf("%s: logical outcome %0d, expected %0d", label, flip, item.value));
            end
          end
          EXPECT_CORRECTED: begin
            if (logical_parity(item.basis, frame ^ injected)) begin
              fail($sformatf("%s: basis %s has a logical error", label, basis_name(item.basis)));
            end
          end
          EXPECT_FRAME_ZERO: begin
            if (frame != '0) fail($sformatf("%s: frame %h is not empty", label, frame));
          end
          EXPECT_FRAME_INJECTED: begin
            if (frame != injected) begin
              fail($sformatf("%s: frame %h, injected %h", label, frame, injected));
            end
          end
          EXPECT_WINDOWS: begin
            int count;
            count = 0;
            foreach (dut.u_tb_monitor.windows[w]) begin
              if (dut.u_tb_monitor.windows[w].experiment == experiment_index) count++;
            end
            if (count != item.value) begin
              fail($sformatf("%s: %0d windows, expected %0d", label, count, item.value));
            end
          end
          EXPECT_CARRY: begin
            bit found;
            found = 1'b0;
            foreach (dut.u_tb_monitor.carries[c]) begin
              carry_record_t record;
              record = dut.u_tb_monitor.carries[c];
              if (record.experiment == experiment_index && record.window == item.window &&
                  record.basis == item.basis) begin
                found = 1'b1;
                if (record.carry != item.carry) begin
                  fail($sformatf("%s: carry %h, expected %h", label, record.carry, item.carry));
                end
              end
            end
            if (!found) fail($sformatf("%s: window %0d applied no carry", label, item.window));
          end
          default: fail($sformatf("%s: expectation not handled", label));
        endcase
      end
    end
    finish_test();
  endtask

  // One experiment past round 65,535, then a short one that starts again at round 0
  task automatic test_round_wrap();
    int windows_long;
    longint timeout;
    check_final_syndrome = 1'b1;
    if (total_rounds <= 65536) fail("+rounds must be above 65536");
    timeout = 2 * longint'(total_rounds) * CYCLES_PER_ROUND;
    send_noise_experiment(experiment_seed(0), total_rounds, p_data, q_measure);
    send_noise_experiment(experiment_seed(1), 33, p_data, q_measure);
    wait_idle(timeout);

    windows_long = 0;
    foreach (dut.u_tb_monitor.windows[k]) begin
      if (dut.u_tb_monitor.windows[k].experiment == 0) windows_long++;
    end
    if (trailers.size() != 2) fail($sformatf("%0d trailers, expected 2", trailers.size()));
    if (trailers[0].records != total_rounds || trailers[0].status[15:0] != 16'(total_rounds) ||
        trailers[0].status[19:16] != 4'd0) begin
      fail($sformatf("long experiment: %0d records, trailer status %h", trailers[0].records,
                     trailers[0].status));
    end
    if (trailers[1].records != 33 || trailers[1].status != 32'd33) begin
      fail($sformatf("experiment after the long one: %0d records, trailer status %h",
                     trailers[1].records, trailers[1].status));
    end
    if (windows_long != windows_of(total_rounds)) begin
      fail($sformatf("long experiment decoded in %0d windows, expected %0d", windows_long,
                     windows_of(total_rounds)));
    end
    expect_reg(REG_ROUNDS, 32'(total_rounds + 33), "rounds stored");
    expect_reg(REG_WINDOWS, 32'(windows_of(total_rounds) + windows_of(33)), "windows handed off");
    $display("round wrap: %0d rounds in %0d windows, trailer rounds field %0d, %0d records",
             total_rounds, windows_long, trailers[0].status[15:0], trailers[0].records);
    finish_test();
  endtask

  // Latency registers over a run longer than 2^20 cycles. The input runs ahead of the decoder,
  // so a window is in flight in every cycle and a wrap of any cycle count lands inside one.
  task automatic test_latency_wrap();
    longint end_cycle;
    longint covered_until;
    int checked;
    int hwm_expected;
    int hwm_checks;
    int experiment_index;
    int straddling;
    logic [31:0] value;
    check_final_syndrome = 1'b1;
    end_cycle = reset_release_cycle + (longint'(1) << 20) + (longint'(1) << 16);
    checked = 0;
    hwm_expected = 0;
    hwm_checks = 0;
    experiment_index = 0;
    expect_reg(REG_LATENCY_LAST, 32'd0, "latency before the first window");

    while (cycle_count < end_cycle) begin
      int handed;
      int latency;
      longint start;
      while (u_source.pending.size() < 2000) begin
        send_noise_experiment(experiment_seed(experiment_index), random_rounds(min_rounds, max_rounds),
                              p_data, q_measure);
        experiment_index++;
      end

      // Read both registers a few cycles after each hand-off
      start = cycle_count;
      while (dut.u_tb_monitor.handoffs == longint'(checked)) begin
        @(posedge clk);
        if (cycle_count - start > 200_000) fail("no window handed off for 200,000 cycles");
      end
      handed = int'(dut.u_tb_monitor.handoffs);
      if (handed != checked + 1) fail("two windows handed off before the first was checked");
      wait_cycles(8);
      latency = dut.u_tb_monitor.windows[checked].latency;
      if (latency > 65535) fail($sformatf("window latency %0d does not fit LATENCY_LAST", latency));
      if (latency > hwm_expected) hwm_expected = latency;
      u_apb.read(REG_LATENCY_LAST, value);
      if (value != 32'(latency)) begin
        fail($sformatf("window %0d: LATENCY_LAST %0d, measured %0d (cycles %0d to %0d)", checked,
                       value, latency, dut.u_tb_monitor.windows[checked].trigger_cycle,
                       dut.u_tb_monitor.windows[checked].handoff_cycle));
      end
      u_apb.read(REG_LATENCY_HWM, value);
      if (value != 32'(hwm_expected)) begin
        fail($sformatf("window %0d: LATENCY_HWM %0d, expected %0d", checked, value, hwm_expected));
      end

      // Clear the mark now and then, which sets it to the latest latency
      if (checked % 7 == 3) begin
        u_apb.write(REG_LATENCY_HWM, 32'd0);
        hwm_expected = latency;
        hwm_checks++;
      end
      if (dut.u_tb_monitor.handoffs != longint'(handed)) fail("a window was handed off during the register reads");
      checked++;
    end

    // Every cycle from the first trigger to the last hand-off lies inside a checked window
    covered_until = dut.u_tb_monitor.windows[0].trigger_cycle;
    straddling = 0;
    foreach (dut.u_tb_monitor.windows[k]) begin
      window_record_t record;
      record = dut.u_tb_monitor.windows[k];
      if (k >= checked) break;
      if (record.trigger_cycle > covered_until) begin
        fail($sformatf("no window in flight from cycle %0d to %0d", covered_until,
                       record.trigger_cycle));
      end
      if (record.handoff_cycle > covered_until) covered_until = record.handoff_cycle;
      if (record.trigger_cycle <= reset_release_cycle + (longint'(1) << 20) &&
          record.handoff_cycle > reset_release_cycle + (longint'(1) << 20)) begin
        straddling++;
      end
    end
    $display("latency wrap: %0d windows checked from cycle %0d to %0d, %0d mark clears, %0d windows span cycle 2^20 after reset",
             checked, dut.u_tb_monitor.windows[0].trigger_cycle, covered_until, hwm_checks, straddling);
    if (covered_until - dut.u_tb_monitor.windows[0].trigger_cycle <= (longint'(1) << 20)) begin
      fail("the checked windows span fewer than 2^20 cycles");
    end
    finish_test();
  endtask

  // Latency at one round per microsecond

  function automatic int decode_cycles(window_record_t record);
    return int'(record.handoff_cycle - record.start_cycle);
  endfunction

  function automatic string window_shape(window_record_t record);
    return $sformatf({"waited %0d and decoded in %0d (extraction %0d, scans %0d, drains %0d, ",
                      "peel %0d), defects X %0d Z %0d, matched by the predecoder X %0d Z %0d, ",
                      "growth steps X %0d Z %0d, fusions applied X %0d Z %0d, queued X %0d Z %0d"},
                     int'(record.start_cycle - record.trigger_cycle), decode_cycles(record),
                     record.extract_cycles, record.scan_cycles, record.drain_cycles,
                     record.peel_cycles, record.defects[0], record.defects[1], record.matched[0],
                     record.matched[1], record.steps[0], record.steps[1], record.unions[0],
                     record.unions[1], record.queued[0], record.queued[1]);
  endfunction

  task automatic test_latency();
    int sent;
    int index;
    int latencies[$];
    int histogram[int];
    int sorted[$];
    int percentile;
    int worst;
    int slowest;
    int over_limit;
    window_record_t record;
    longint window_cycles;
    logic [31:0] value;
    check_final_syndrome = 1'b1;
    sent = 0;
    index = 0;
    while (sent < total_rounds) begin
      int rounds;
      rounds = (total_rounds - sent < experiment_rounds) ? total_rounds - sent : experiment_rounds;
      send_noise_experiment(experiment_seed(index), rounds, p_data, q_measure);
      sent += rounds;
      index++;
      throttle(4096);
    end
    wait_outputs();

    foreach (dut.u_tb_monitor.windows[k]) latencies.push_back(dut.u_tb_monitor.windows[k].latency);
    if (latencies.size() == 0) fail("no window was decoded");
    sorted = latencies;
    sorted.sort();
    percentile = sorted[(latencies.size() * 999 + 999) / 1000 - 1];
    worst = 0;
    foreach (latencies[k]) begin
      histogram[latencies[k] / 32]++;
      if (latencies[k] > latencies[worst]) worst = k;
    end

    $display("latency: %0d rounds in %0d experiments of up to %0d rounds, p = q = %.4f, one round every %0d cycles",
             total_rounds, index, experiment_rounds, p_data, CYCLES_PER_ROUND);
    $display("latency: %0d windows, trigger round stored to hand-off, in cycles", latencies.size());
    $display("  bin (cycles)   windows");
    foreach (histogram[bin]) begin
      $display("  %5d-%-5d   %0d", bin * 32, bin * 32 + 31, histogram[bin]);
    end
    $display("latency: median %0d, 99.9th percentile %0d, maximum %0d (limit 704)",
             sorted[sorted.size() / 2], percentile, sorted[$]);
    over_limit = 0;
    slowest = 0;
    foreach (dut.u_tb_monitor.windows[k]) begin
      if (latencies[k] > 704) over_limit++;
      if (decode_cycles(dut.u_tb_monitor.windows[k]) >
          decode_cycles(dut.u_tb_monitor.windows[slowest])) begin
        slowest = k;
      end
    end
    $display("latency: %0d windows (%.2f %%) over 704 cycles", over_limit,
             100.0 * over_limit / latencies.size());
    record = dut.u_tb_monitor.windows[worst];
    $display("latency: worst window is experiment %0d window %0d, %0d cycles: %s",
             record.experiment, record.window, record.latency, window_shape(record));
    $display("latency: defects of the worst window as (layer,detector), * when matched by the predecoder");
    $write("%s", dut.u_tb_monitor.window_defects[worst]);
    record = dut.u_tb_monitor.windows[slowest];
    $display("latency: slowest decode is experiment %0d window %0d, %0d cycles: %s",
             record.experiment, record.window, decode_cycles(record), window_shape(record));
    window_cycles = dut.u_tb_monitor.window_cycles;
    if (window_cycles == 0) window_cycles = 1;
    $display("phases: extraction %0d, scans %0d, drains %0d, waiting for peel %0d, waiting for hand-off %0d, of %0d decode cycles",
             dut.u_tb_monitor.extract_cycles, dut.u_tb_monitor.scan_cycles,
             dut.u_tb_monitor.drain_cycles, dut.u_tb_monitor.peel_cycles,
             dut.u_tb_monitor.handoff_wait_cycles, dut.u_tb_monitor.window_cycles);
    $display("phases: extraction %.1f %%, scans %.1f %%, drains %.1f %%, waiting for peel %.1f %%",
             100.0 * dut.u_tb_monitor.extract_cycles / window_cycles,
             100.0 * dut.u_tb_monitor.scan_cycles / window_cycles,
             100.0 * dut.u_tb_monitor.drain_cycles / window_cycles,
             100.0 * dut.u_tb_monitor.peel_cycles / window_cycles);
    $display("latency: s_axis_tready low in %0d cycles", u_source.ready_low_cycles);
    u_apb.read(REG_LATENCY_HWM, value);
    $display("latency: LATENCY_HWM reads %0d", value);
    if (int'(value) != sorted[$]) fail($sformatf("LATENCY_HWM %0d, longest measured %0d", value, sorted[$]));
    if (u_source.ready_low_cycles != 0) fail("s_axis_tready dropped at one round per microsecond");
    if (percentile > 704) fail($sformatf("99.9th percentile latency %0d cycles exceeds 704", percentile));
    finish_test();
  endtask

  // Accuracy against the global decoder

  function automatic void wilson(int failures, int trials, output real low, output real high);
    real z;
    real rate;
    real center;
    real half;
    z = 1.96;
    rate = real'(failures) / trials;
    center = (rate + z * z / (2.0 * trials)) / (1.0 + z * z / trials);
    half = z * $sqrt(rate * (1.0 - rate) / trials + z * z / (4.0 * trials * trials)) /
        (1.0 + z * z / trials);
    low = center - half;
    high = center + half;
  endfunction

  function automatic void print_rate(string label, int failures, int trials);
    real low;
    real high;
    wilson(failures, trials, low, high);
    $display("  %-22s %6d / %-6d  %.5f  [%.5f, %.5f]", label, failures, trials,
             real'(failures) / trials, low, high);
  endfunction

  task automatic test_accuracy();
    bit truth[$][2];
    bit global_flip[$][2];
    int block_fails[3];
    int global_fails[3];
    int block_only;
    int global_only;
    real ratio;
    real spread;
    check_final_syndrome = 1'b1;
    for (int e = 0; e < experiments; e++) begin
      bit truth_row[2];
      bit global_row[2];
      send_noise_experiment(experiment_seed(e), 33, p_data, q_measure);
      for (int b = 0; b < 2; b++) begin
        truth_row[b] = ufd_noise_logical(b) != 0;
        global_row[b] = ufd_global_decode(b) != 0;
      end
      truth.push_back(truth_row);
      global_flip.push_back(global_row);
      throttle(4096);
    end
    wait_outputs();
    if (trailers.size() != experiments) begin
      fail($sformatf("%0d trailers for %0d experiments", trailers.size(), experiments));
    end

    block_fails = '{0, 0, 0};
    global_fails = '{0, 0, 0};
    block_only = 0;
    global_only = 0;
    for (int e = 0; e < experiments; e++) begin
      bit block_fail[2];
      bit global_fail[2];
      block_fail[0] = trailers[e].flip_x != truth[e][0];
      block_fail[1] = trailers[e].flip_z != truth[e][1];
      global_fail[0] = global_flip[e][0] != truth[e][0];
      global_fail[1] = global_flip[e][1] != truth[e][1];
      for (int b = 0; b < 2; b++) begin
        block_fails[b] += int'(block_fail[b]);
        global_fails[b] += int'(global_fail[b]);
      end
      block_fails[2] += int'(block_fail[0] || block_fail[1]);
      global_fails[2] += int'(global_fail[0] || global_fail[1]);
      block_only += int'((block_fail[0] || block_fail[1]) && !(global_fail[0] || global_fail[1]));
      global_only += int'(!(block_fail[0] || block_fail[1]) && (global_fail[0] || global_fail[1]));
    end

    $display("accuracy: %0d experiments of 33 rounds, p = q = %.4f, logical failures", experiments,
             p_data);
    $display("  %-22s %15s  %-7s  95 %% interval (Wilson)", "decoder and basis", "failures", "rate");
    print_rate("block, basis X", block_fails[0], experiments);
    print_rate("block, basis Z", block_fails[1], experiments);
    print_rate("block, either basis", block_fails[2], experiments);
    print_rate("global, basis X", global_fails[0], experiments);
    print_rate("global, basis Z", global_fails[1], experiments);
    print_rate("global, either basis", global_fails[2], experiments);
    if (global_fails[2] == 0) begin
      $display("accuracy: the global decoder made no error, so the ratio is undefined");
      if (block_fails[2] != 0) fail("the block failed where the global decoder never did");
    end else begin
      // Both decoders see the same experiments, so the interval of the ratio comes from the
      // experiments where only one of them fails (delta method on the log of paired rates)
      ratio = real'(block_fails[2]) / global_fails[2];
      $display("accuracy: %0d experiments failed by the block only, %0d by the global decoder only",
               block_only, global_only);
      if (block_fails[2] == 0) begin
        $display("accuracy: ratio of the combined failure rates (block / global) %.3f, limit 1.15",
                 ratio);
      end else begin
        spread = 1.96 * $sqrt(real'(block_only + global_only) / (real'(block_fails[2]) * global_fails[2]));
        $display("accuracy: ratio of the combined failure rates (block / global) %.3f, 95 %% interval %.3f to %.3f, limit 1.15",
                 ratio, ratio * $exp(-spread), ratio * $exp(spread));
      end
      if (ratio > 1.15) fail($sformatf("failure rate ratio %.3f exceeds 1.15", ratio));
    end
    finish_test();
  endtask

  // Link events for the directed tests below, which look back on them once a run has drained

  typedef enum int {
    PROBE_ROUND,
    PROBE_EXPERIMENT_START,
    PROBE_BASIS_START,
    PROBE_EXTRACT_DONE,
    PROBE_SCAN_START,
    PROBE_SCAN_DONE,
    PROBE_DRAIN_START,
    PROBE_DRAIN_DONE,
    PROBE_FINISH,
    PROBE_ABORT,
    PROBE_OVERFLOW,
    PROBE_MATCH,
    PROBE_UNION,
    PROBE_TOGGLE,
    PROBE_HANDOFF,
    PROBE_TRAILER_END
  } probe_kind_e;

  typedef enum int {
    PHASE_IDLE,
    PHASE_EXTRACT,
    PHASE_SCAN,
    PHASE_DRAIN,
    PHASE_BETWEEN
  } probe_phase_e;

  // Window counts the hand-offs since probe_start, so it names the window in flight
  typedef struct {
    probe_kind_e  kind;
    longint       cycle;
    int           window;
    basis_e       basis;
    int           vertex;
    int           dir;
    bit           first;
    bit           last;
    probe_phase_e phase;
  } probe_event_t;

  probe_event_t probe_log[$];
  bit           probe_on;
  int           probe_windows;
  probe_phase_e probe_phase;

  function automatic void probe_note(probe_kind_e kind, int vertex = 0, int dir = 0, bit first = 1'b0,
                                     bit last = 1'b0);
    probe_log.push_back('{kind: kind, cycle: cycle_count, window: probe_windows,
                          basis: dut.ctrl.ctx.basis, vertex: vertex, dir: dir, first: first,
                          last: last, phase: probe_phase});
  endfunction

  initial begin
    bit overflow_before;
    bit units_reset;
    bit rst_n_before;
    probe_on = 1'b0;
    probe_windows = 0;
    probe_phase = PHASE_IDLE;
    overflow_before = 1'b0;
    rst_n_before = 1'b0;
    forever begin
      @(posedge clk);
      units_reset = !rst_n_before;
      rst_n_before = rst_n;
      if (units_reset || !probe_on) begin
        probe_phase = PHASE_IDLE;
        overflow_before = 1'b0;
        continue;
      end
      if (dut.round_bus.valid && dut.round_bus.ready) begin
        probe_note(PROBE_ROUND, int'(dut.round_bus.round), 0, dut.round_bus.first, dut.round_bus.last);
      end
      if (dut.ctrl.experiment_start) probe_note(PROBE_EXPERIMENT_START);
      if (dut.ctrl.basis_start) probe_note(PROBE_BASIS_START);
      if (dut.ctrl.queue_overflow && !overflow_before) probe_note(PROBE_OVERFLOW);
      overflow_before = dut.ctrl.queue_overflow;
      if (dut.match_push.valid && dut.match_push.ready) begin
        probe_note(PROBE_MATCH, int'(dut.match_push.entry.vertex), int'(dut.match_push.entry.dir));
      end
      if (dut.union_bus.valid && dut.union_bus.ready) begin
        probe_note(PROBE_UNION, int'(dut.union_bus.fusion.vertex), int'(dut.union_bus.fusion.dir));
      end
      if (dut.toggle_bus.valid) begin
        probe_note(PROBE_TOGGLE, int'(dut.toggle_bus.edge_ref.vertex), int'(dut.toggle_bus.edge_ref.dir));
      end
      if (dut.ctrl.extract_done) probe_note(PROBE_EXTRACT_DONE);
      if (dut.ctrl.scan_start) probe_note(PROBE_SCAN_START);
      if (dut.ctrl.scan_done) probe_note(PROBE_SCAN_DONE);
      if (dut.ctrl.drain_start) probe_note(PROBE_DRAIN_START);
      if (dut.ctrl.drain_done) probe_note(PROBE_DRAIN_DONE);
      if (dut.ctrl.basis_finish) probe_note(PROBE_FINISH);
      if (dut.ctrl.basis_abort) probe_note(PROBE_ABORT);
      if (dut.handoff.valid && dut.handoff.ready) begin
        probe_note(PROBE_HANDOFF, 0, 0, 1'b0, dut.handoff.last);
        probe_windows++;
      end
      if (m_axis_tvalid && m_axis_tready && m_axis_tlast) probe_note(PROBE_TRAILER_END);

      // Phase for the next cycle's events
      if (dut.ctrl.basis_start) probe_phase = PHASE_EXTRACT;
      if (dut.ctrl.extract_done || dut.ctrl.scan_done || dut.ctrl.drain_done) probe_phase = PHASE_BETWEEN;
      if (dut.ctrl.scan_start) probe_phase = PHASE_SCAN;
      if (dut.ctrl.drain_start) probe_phase = PHASE_DRAIN;
      if (dut.ctrl.basis_finish || dut.ctrl.basis_abort) probe_phase = PHASE_IDLE;
    end
  end

  function automatic void probe_start();
    probe_log.delete();
    probe_windows = 0;
    probe_on = 1'b1;
  endfunction

  // Events of one kind, of one window and basis unless those are negative
  function automatic void probe_select(probe_kind_e kind, int window, int basis,
                                       ref probe_event_t found[$]);
    found.delete();
    foreach (probe_log[k]) begin
      if (probe_log[k].kind != kind) continue;
      if (window >= 0 && probe_log[k].window != window) continue;
      if (basis >= 0 && int'(probe_log[k].basis) != basis) continue;
      found.push_back(probe_log[k]);
    end
  endfunction

  function automatic longint probe_cycle(probe_kind_e kind, int window, int basis, string what);
    probe_event_t found[$];
    probe_select(kind, window, basis, found);
    if (found.size() != 1) fail($sformatf("%s: %0d events, expected one", what, found.size()));
    return found[0].cycle;
  endfunction

  // Directed experiments built from physical errors, as in the case files

  function automatic ufd_tb_case_experiment new_experiment(int rounds);
    ufd_tb_case_experiment experiment;
    experiment = new();
    experiment.rounds = rounds;
    experiment.cfg = default_cfg();
    return experiment;
  endfunction

  // The basis is the one whose stabilizers see the error, as in a case file
  function automatic void add_data_error(ufd_tb_case_experiment experiment, basis_e basis, int qubit,
                                         int round);
    experiment.data_basis.push_back(basis);
    experiment.data_qubit.push_back(qubit);
    experiment.data_round.push_back(round);
  endfunction

  function automatic void add_measure_error(ufd_tb_case_experiment experiment, basis_e basis,
                                            int detector, int round);
    experiment.measure_basis.push_back(basis);
    experiment.measure_detector.push_back(detector);
    experiment.measure_round.push_back(round);
  endfunction

  function automatic void injected_errors(ufd_tb_case_experiment experiment, output frame_t errors_x,
                                          output frame_t errors_z);
    det_row_t row_x;
    det_row_t row_z;
    experiment.outcomes(experiment.rounds - 1, row_x, row_z, errors_x, errors_z);
  endfunction

  // Rounds from..to; the experiment's last round takes the final mark only when asked, so that a
  // later first mark can close the experiment with a made-up final round
  task automatic push_experiment(ufd_tb_case_experiment experiment, int from, int to, bit final_mark);
    for (int r = from; r <= to; r++) begin
      det_row_t row_x;
      det_row_t row_z;
      frame_t errors_x;
      frame_t errors_z;
      bit ends;
      experiment.outcomes(r, row_x, row_z, errors_x, errors_z);
      ends = r == experiment.rounds - 1;
      u_source.push_round(row_x, row_z, r == 0, final_mark && ends, 1'b1, ends);
    end
  endtask

  function automatic trailer_t trailer_at(int index);
    if (index >= trailers.size()) begin
      fail($sformatf("trailer %0d missing, %0d received", index, trailers.size()));
    end
    return trailers[index];
  endfunction

  function automatic string number_list(int numbers[$]);
    string text;
    text = "";
    foreach (numbers[k]) text = {text, (k == 0) ? "" : " ", $sformatf("%0d", numbers[k])};
    return text;
  endfunction

  function automatic string qubit_list(frame_t frame);
    string text;
    text = "";
    for (int q = 0; q < int'(QUBITS); q++) begin
      if (frame[q]) text = {text, (text.len() == 0) ? "" : " ", $sformatf("%0d", q)};
    end
    return (text.len() == 0) ? "none" : text;
  endfunction

  task automatic expect_frames(trailer_t trailer, frame_t frame_x, frame_t frame_z, string what);
    if (trailer.frame_x != frame_x || trailer.frame_z != frame_z) begin
      fail($sformatf("%s: frame X {%s} Z {%s}, expected X {%s} Z {%s}", what,
                     qubit_list(trailer.frame_x), qubit_list(trailer.frame_z), qubit_list(frame_x),
                     qubit_list(frame_z)));
    end
  endtask

  // Detector across a spatial edge by the Decoding specification's lattice, or -1 for a
  // boundary edge or no edge
  function automatic int spatial_neighbor(basis_e basis, int det, int dir);
    int a;
    int b;
    int far_a;
    int far_b;
    if (edge_qubit(basis, det, dir) < 0) return -1;
    detector_corner(basis, det, a, b);
    far_a = (dir <= 2) ? a - 1 : a + 1;
    far_b = (dir == 1 || dir == 3) ? b - 1 : b + 1;
    if (!is_stabilizer(basis, far_a, far_b)) return -1;
    return detector_at(basis, far_a, far_b);
  endfunction

  // Boundary edges of a detector, lowest code first
  function automatic void boundary_dirs(basis_e basis, int det, ref int dirs[$]);
    dirs.delete();
    for (int dir = 1; dir <= 4; dir++) begin
      if (edge_qubit(basis, det, dir) >= 0 && spatial_neighbor(basis, det, dir) < 0) dirs.push_back(dir);
    end
  endfunction

  // Two detectors whose corners differ by three rows or columns are at least three edges apart
  function automatic bit far_apart(basis_e basis, int first, int second);
    int a1;
    int b1;
    int a2;
    int b2;
    detector_corner(basis, first, a1, b1);
    detector_corner(basis, second, a2, b2);
    return (a1 - a2 >= 3 || a2 - a1 >= 3 || b1 - b2 >= 3 || b2 - b1 >= 3);
  endfunction

  function automatic frame_t experiment_frame(ufd_tb_case_experiment experiment, basis_e basis);
    frame_t errors_x;
    frame_t errors_z;
    injected_errors(experiment, errors_x, errors_z);
    return (basis == BASIS_X) ? errors_x : errors_z;
  endfunction

  // Lone defects at (layers[k], dets[k]), each from an error on the qubit of its detector's
  // boundary edge number pick. Every one must be matched to B on its lowest-coded boundary edge,
  // in ascending vertex order, so the frame holds the qubits of those edges whichever edge the
  // error was on.
  task automatic run_lone_boundary(basis_e basis, int dets[$], int layers[$], int pick);
    ufd_tb_case_experiment experiment;
    frame_t expected;
    int expected_keys[$];
    probe_event_t match_events[$];
    probe_event_t others[$];
    trailer_t trailer;
    int first_trailer;
    string what;
    experiment = new_experiment(22);
    expected = '0;
    what = $sformatf("basis %s, edge %0d of detectors", basis_name(basis), pick);
    foreach (dets[k]) begin
      int dirs[$];
      boundary_dirs(basis, dets[k], dirs);
      if (pick >= dirs.size()) fail($sformatf("detector %0d has %0d boundary edges", dets[k], dirs.size()));
      add_data_error(experiment, basis, edge_qubit(basis, dets[k], dirs[pick]), layers[k]);
      expected[edge_qubit(basis, dets[k], dirs[0])] = 1'b1;
      expected_keys.push_back((layers[k] * 64 + dets[k]) * 8 + dirs[0]);
      what = {what, $sformatf(" %0d", dets[k])};
    end
    expected_keys.sort();

    probe_start();
    first_trailer = trailers.size();
    push_experiment(experiment, 0, experiment.rounds - 1, 1'b1);
    wait_outputs();
    probe_on = 1'b0;

    probe_select(PROBE_MATCH, 0, int'(basis), match_events);
    if (match_events.size() != expected_keys.size()) begin
      fail($sformatf("%s: %0d match pushes, expected %0d", what, match_events.size(), expected_keys.size()));
    end
    foreach (match_events[k]) begin
      if (match_events[k].vertex * 8 + match_events[k].dir != expected_keys[k]) begin
        fail($sformatf("%s: match push %0d is %s %s, expected %s %s", what, k,
                       vertex_name(match_events[k].vertex), dir_name(match_events[k].dir),
                       vertex_name(expected_keys[k] / 8), dir_name(expected_keys[k] % 8)));
      end
    end
    probe_select(PROBE_MATCH, 0, 1 - int'(basis), others);
    if (others.size() != 0) fail($sformatf("%s: %0d match pushes in the other basis", what, others.size()));

    trailer = trailer_at(first_trailer);
    if (basis == BASIS_X) expect_frames(trailer, expected, '0, what);
    else expect_frames(trailer, '0, expected, what);
  endtask

  // Lone defects at detectors with two boundary edges, in both bases
  task automatic test_boundary_tie();
    int runs;
    check_final_syndrome = 1'b1;
    runs = 0;
    for (int basis = 0; basis < 2; basis++) begin
      int corners[$];
      int remaining[$];
      int layer;
      for (int det = 0; det < int'(DETECTORS); det++) begin
        int dirs[$];
        boundary_dirs(basis_e'(basis), det, dirs);
        if (dirs.size() == 2) corners.push_back(det);
      end
      $display("basis %s: detectors with two boundary edges %s", basis_name(basis_e'(basis)),
               number_list(corners));
      if (corners.size() != 10) fail($sformatf("%0d detectors with two boundary edges", corners.size()));

      // One lone defect per experiment, from an error on either edge
      foreach (corners[k]) begin
        for (int pick = 0; pick < 2; pick++) begin
          int dets[$];
          int layers[$];
          dets.push_back(corners[k]);
          layers.push_back(5);
          run_lone_boundary(basis_e'(basis), dets, layers, pick);
          runs++;
        end
      end

      // All of them in one experiment, several to a layer, so the pushes must ascend
      for (int pick = 0; pick < 2; pick++) begin
        int dets[$];
        int layers[$];
        remaining = corners;
        layer = 3;
        while (remaining.size() != 0) begin
          int placed[$];
          int left[$];
          if (layer > 21) fail("lone defects need more layers than a window has");
          foreach (remaining[k]) begin
            bit clear;
            clear = 1'b1;
            foreach (placed[j]) clear &= far_apart(basis_e'(basis), placed[j], remaining[k]);
            if (clear) placed.push_back(remaining[k]);
            else left.push_back(remaining[k]);
          end
          foreach (placed[j]) begin
            dets.push_back(placed[j]);
            layers.push_back(layer);
          end
          remaining = left;
          layer += 5;
        end
        run_lone_boundary(basis_e'(basis), dets, layers, pick);
        runs++;
      end
    end
    $display("boundary ties: %0d experiments, every lone defect matched on its lowest-coded boundary edge", runs);
    finish_test();
  endtask

  // A one-round experiment whose round arrives around the hand-off of the previous experiment's
  // last window, while that window's trailer is still to be sent. The sweep is set from a first
  // run, which gives the decode time and the delay from a push to the round being stored.
  localparam int RACE_SPAN = 8;
  localparam int RACE_HOLD = 48;

  task automatic race_pair(ufd_tb_case_experiment first, ufd_tb_case_experiment second, bit held,
                           longint push_offset, bit calibrate, output longint final_cycle,
                           output longint handoff_cycle, output longint push_cycle,
                           output longint second_stored);
    probe_event_t rounds[$];
    probe_event_t starts[$];
    probe_event_t trailer_ends[$];
    frame_t errors_x;
    frame_t errors_z;
    trailer_t trailer;
    int first_trailer;
    bit pushed;
    bit released;
    longint start;

    probe_start();
    first_trailer = trailers.size();
    u_sink.stall = held;
    push_experiment(first, 0, first.rounds - 1, 1'b1);
    final_cycle = -1;
    handoff_cycle = -1;
    push_cycle = -1;
    pushed = 1'b0;
    released = !held;
    start = cycle_count;
    while (!(pushed && released && handoff_cycle >= 0)) begin
      @(posedge clk);
      if (cycle_count - start > 100_000) fail("race: the first experiment was never handed off");
      if (dut.round_bus.valid && dut.round_bus.ready && dut.round_bus.last && final_cycle < 0) begin
        final_cycle = cycle_count;
      end
      if (dut.handoff.valid && dut.handoff.ready && dut.handoff.last && handoff_cycle < 0) begin
        handoff_cycle = cycle_count;
      end
      if (held && !released && handoff_cycle >= 0 && cycle_count >= handoff_cycle + longint'(RACE_HOLD)) begin
        u_sink.stall = 1'b0;
        released = 1'b1;
      end
      if (!pushed && final_cycle >= 0) begin
        if (calibrate ? (m_axis_tvalid && m_axis_tready && m_axis_tlast) :
            cycle_count >= final_cycle + push_offset) begin
          push_experiment(second, 0, 0, 1'b1);
          push_cycle = cycle_count;
          pushed = 1'b1;
        end
      end
    end
    wait_outputs();
    wait_cycles(20);
    probe_on = 1'b0;

    probe_select(PROBE_ROUND, -1, -1, rounds);
    second_stored = -1;
    foreach (rounds[k]) if (rounds[k].first && rounds[k].last) second_stored = rounds[k].cycle;
    if (second_stored < 0) fail("race: the one-round experiment was never stored");

    // The second experiment starts only after the first one's trailer has left
    probe_select(PROBE_EXPERIMENT_START, -1, -1, starts);
    probe_select(PROBE_TRAILER_END, -1, -1, trailer_ends);
    if (starts.size() != 2 || trailer_ends.size() != 2) begin
      fail($sformatf("race: %0d experiment starts and %0d trailers", starts.size(), trailer_ends.size()));
    end
    if (starts[1].cycle <= trailer_ends[0].cycle) begin
      fail($sformatf("race: second experiment started at cycle %0d, first trailer ended at %0d",
                     starts[1].cycle, trailer_ends[0].cycle));
    end

    // Every injected error sits on the lowest-coded boundary edge of a lone defect
    injected_errors(first, errors_x, errors_z);
    trailer = trailer_at(first_trailer);
    expect_frames(trailer, errors_x, errors_z, "race: first trailer");
    if (trailer.status != 32'(first.rounds) || trailer.records != first.rounds) begin
      fail($sformatf("race: first trailer status %h after %0d records", trailer.status, trailer.records));
    end
    injected_errors(second, errors_x, errors_z);
    trailer = trailer_at(first_trailer + 1);
    expect_frames(trailer, errors_x, errors_z, "race: second trailer");
    if (trailer.status != 32'd1 || trailer.records != 1) begin
      fail($sformatf("race: second trailer status %h after %0d records", trailer.status, trailer.records));
    end
  endtask

  task automatic test_trailer_race();
    ufd_tb_case_experiment first;
    ufd_tb_case_experiment second;
    longint final_cycle;
    longint handoff_cycle;
    longint push_cycle;
    longint second_stored;
    longint decode_span;
    longint store_delay;
    bit held;
    bit reached[int];
    check_final_syndrome = 1'b1;
    if (variant != "held" && variant != "ready") fail($sformatf("trailer race variant '%s'", variant));
    held = variant == "held";
    first = new_experiment(22);
    add_data_error(first, BASIS_X, 44, 3);
    add_data_error(first, BASIS_Z, 1, 3);
    second = new_experiment(1);
    add_data_error(second, BASIS_X, 66, 0);
    add_data_error(second, BASIS_Z, 120, 0);

    race_pair(first, second, held, 0, 1'b1, final_cycle, handoff_cycle, push_cycle, second_stored);
    decode_span = handoff_cycle - final_cycle;
    store_delay = second_stored - push_cycle;
    $display("trailer race: last window handed off %0d cycles after its final round, a round stored %0d cycles after its push",
             decode_span, store_delay);

    for (int offset = -RACE_SPAN; offset <= RACE_SPAN; offset++) begin
      int distance;
      race_pair(first, second, held, decode_span + longint'(offset) - store_delay, 1'b0, final_cycle,
                handoff_cycle, push_cycle, second_stored);
      distance = int'(second_stored - handoff_cycle);
      $display("trailer race: one-round experiment stored %0d cycles after the hand-off", distance);
      reached[distance] = 1'b1;
    end
    for (int distance = -RACE_SPAN; distance <= RACE_SPAN; distance++) begin
      if (!reached.exists(distance)) begin
        fail($sformatf("trailer race: no run stored the round %0d cycles after the hand-off", distance));
      end
    end
    finish_test();
  endtask

  // An experiment left open is closed by the first mark of a one-round experiment, so ingest
  // stores a made-up final round and that round back to back. The pair is swept around the end
  // of the open experiment's first window, set from a first run as above. LATENCY_LAST is read
  // eight cycles after every hand-off.
  task automatic made_up_pair(ufd_tb_case_experiment first, ufd_tb_case_experiment second,
                              longint push_offset, bit calibrate, ref int latency_checks,
                              output longint window_start, output longint window_end,
                              output longint push_cycle, output longint made_up_stored,
                              output longint second_stored);
    probe_event_t rounds[$];
    frame_t errors_x;
    frame_t errors_z;
    trailer_t trailer;
    int first_trailer;
    int first_window;
    longint start;
    longint push_at;
    longint read_at;
    longint handed;
    logic [31:0] status;

    probe_start();
    first_trailer = trailers.size();
    first_window = dut.u_tb_monitor.windows.size();
    handed = dut.u_tb_monitor.handoffs;
    push_experiment(first, 0, first.rounds - 1, 1'b0);
    window_start = -1;
    window_end = -1;
    push_cycle = -1;
    push_at = -1;
    read_at = -1;
    start = cycle_count;
    while (!(push_cycle >= 0 && read_at < 0 && u_source.idle() && ufd_model_out_count() == 0)) begin
      @(posedge clk);
      if (cycle_count - start > 200_000) fail("made-up round: the experiments did not drain");
      if (dut.ctrl.basis_start && window_start < 0) begin
        window_start = cycle_count;
        if (!calibrate) push_at = window_start + push_offset;
      end
      if (dut.ctrl.basis_finish && dut.ctrl.ctx.basis == BASIS_Z && window_end < 0) begin
        window_end = cycle_count;
        if (calibrate) push_at = window_end + 200;
      end
      if (dut.handoff.valid && dut.handoff.ready) begin
        if (read_at >= 0) fail("made-up round: two hand-offs within eight cycles");
        read_at = cycle_count + 8;
      end
      if (push_cycle < 0 && push_at >= 0 && cycle_count >= push_at) begin
        push_experiment(second, 0, 0, 1'b1);
        push_cycle = cycle_count;
      end
      if (read_at >= 0 && cycle_count >= read_at && (push_cycle >= 0 || push_at - cycle_count > 8)) begin
        logic [31:0] value;
        handed++;
        if (dut.u_tb_monitor.handoffs != handed) fail("made-up round: a hand-off was missed");
        u_apb.read(REG_LATENCY_LAST, value);
        if (dut.u_tb_monitor.handoffs != handed) fail("made-up round: a window was handed off during the LATENCY_LAST read");
        if (value != 32'(dut.u_tb_monitor.windows[$].latency)) begin
          fail($sformatf("made-up round: LATENCY_LAST %0d, window measured %0d", value,
                         dut.u_tb_monitor.windows[$].latency));
        end
        latency_checks++;
        read_at = -1;
      end
    end
    wait_cycles(20);
    probe_on = 1'b0;

    window_end = probe_cycle(PROBE_FINISH, 0, int'(BASIS_Z), "made-up round: end of the first window");
    probe_select(PROBE_ROUND, -1, -1, rounds);
    made_up_stored = -1;
    second_stored = -1;
    foreach (rounds[k]) begin
      if (!rounds[k].first && rounds[k].last) made_up_stored = rounds[k].cycle;
      if (rounds[k].first && rounds[k].last) second_stored = rounds[k].cycle;
    end
    if (made_up_stored < 0 || second_stored < 0) fail("made-up round: a round of the pair was never stored");

    // Windows, trailers and counts
    if (dut.u_tb_monitor.windows.size() != first_window + 3) begin
      fail($sformatf("made-up round: %0d windows, expected 3", dut.u_tb_monitor.windows.size() - first_window));
    end
    if (dut.u_tb_monitor.windows[first_window+1].rounds != first.rounds + 1 - int'(COMMIT_LAYERS) ||
        dut.u_tb_monitor.windows[first_window+2].rounds != 1) begin
      fail($sformatf("made-up round: last windows of %0d and %0d rounds",
                     dut.u_tb_monitor.windows[first_window+1].rounds,
                     dut.u_tb_monitor.windows[first_window+2].rounds));
    end
    trailer = trailer_at(first_trailer);
    status = trailer.status;
    if (status[15:0] != 16'(first.rounds + 1) || !status[TRAILER_SEQUENCE] || !status[TRAILER_LOST_FINAL] ||
        status[TRAILER_CAPACITY] || status[TRAILER_FRAMING]) begin
      fail($sformatf("made-up round: closed experiment's trailer status %h", status));
    end
    if (trailer.frame_x == '0 || trailer.frame_z == '0) fail("made-up round: closed experiment has an empty frame");
    injected_errors(second, errors_x, errors_z);
    trailer = trailer_at(first_trailer + 1);
    expect_frames(trailer, errors_x, errors_z, "made-up round: one-round experiment");
    if (trailer.status != 32'd1) fail($sformatf("made-up round: one-round trailer status %h", trailer.status));
  endtask

  task automatic test_made_up_race();
    ufd_tb_case_experiment first;
    ufd_tb_case_experiment second;
    longint window_start;
    longint window_end;
    longint push_cycle;
    longint made_up_stored;
    longint second_stored;
    longint decode_span;
    longint store_delay;
    int latency_checks;
    bit reached[int];
    check_final_syndrome = 1'b1;
    latency_checks = 0;

    // 26 rounds without a final mark, so the made-up final round is round 26
    first = new_experiment(26);
    add_data_error(first, BASIS_X, 44, 3);
    add_data_error(first, BASIS_Z, 1, 3);
    add_data_error(first, BASIS_Z, 117, 14);
    second = new_experiment(1);
    add_data_error(second, BASIS_X, 66, 0);
    add_data_error(second, BASIS_Z, 120, 0);

    made_up_pair(first, second, 0, 1'b1, latency_checks, window_start, window_end, push_cycle,
                 made_up_stored, second_stored);
    decode_span = window_end - window_start;
    store_delay = made_up_stored - push_cycle;
    $display("made-up round: first window decoded in %0d cycles, made-up round stored %0d cycles after the push, the next round %0d after that",
             decode_span, store_delay, second_stored - made_up_stored);
    if (decode_span - longint'(RACE_SPAN) - store_delay < 0) fail("made-up round: the first window decodes too fast to sweep");

    for (int offset = -RACE_SPAN; offset <= RACE_SPAN; offset++) begin
      int distance;
      made_up_pair(first, second, decode_span + longint'(offset) - store_delay, 1'b0, latency_checks,
                   window_start, window_end, push_cycle, made_up_stored, second_stored);
      distance = int'(made_up_stored - window_end);
      $display("made-up round: stored %0d cycles after basis Z ended, the next round %0d cycles later",
               distance, second_stored - made_up_stored);
      reached[distance] = 1'b1;
    end
    for (int distance = -RACE_SPAN; distance <= RACE_SPAN; distance++) begin
      if (!reached.exists(distance)) begin
        fail($sformatf("made-up round: no run stored it %0d cycles after basis Z ended", distance));
      end
    end
    if (latency_checks != 3 * (2 * RACE_SPAN + 2)) begin
      fail($sformatf("made-up round: LATENCY_LAST read after %0d hand-offs only", latency_checks));
    end
    $display("made-up round: LATENCY_LAST read after each of %0d hand-offs", latency_checks);
    finish_test();
  endtask

  // Two errors next to each other leave two defects two edges apart, which grow twice and unite
  // in the last drain, so the basis finishes just after the union's path toggles. First one pair
  // moved through every layer, then every such pair of both bases in layer 8, where some bases
  // finish in the drain_done cycle itself.
  task automatic run_last_union(ufd_tb_case_experiment experiment, bit [1:0] bases, string what,
                                ref int same_cycle);
    frame_t errors_x;
    frame_t errors_z;
    trailer_t trailer;
    int first_trailer;
    probe_start();
    first_trailer = trailers.size();
    push_experiment(experiment, 0, experiment.rounds - 1, 1'b1);
    wait_outputs();
    probe_on = 1'b0;

    for (int basis = 0; basis < 2; basis++) begin
      probe_event_t unions[$];
      probe_event_t drain_starts[$];
      probe_event_t drain_dones[$];
      probe_event_t toggles[$];
      longint finish;
      string label;
      if (!bases[basis]) continue;
      label = $sformatf("%s, basis %s", what, basis_name(basis_e'(basis)));
      finish = probe_cycle(PROBE_FINISH, 0, basis, label);
      probe_select(PROBE_UNION, 0, basis, unions);
      probe_select(PROBE_DRAIN_START, 0, basis, drain_starts);
      probe_select(PROBE_DRAIN_DONE, 0, basis, drain_dones);
      probe_select(PROBE_TOGGLE, 0, basis, toggles);
      if (unions.size() == 0 || drain_dones.size() == 0 || toggles.size() == 0) begin
        fail($sformatf("%s: %0d unions, %0d drains, %0d toggles", label, unions.size(),
                       drain_dones.size(), toggles.size()));
      end
      if (unions[$].cycle < drain_starts[$].cycle || unions[$].cycle > drain_dones[$].cycle) begin
        fail($sformatf("%s: last union at cycle %0d outside the last drain (%0d to %0d)", label,
                       unions[$].cycle, drain_starts[$].cycle, drain_dones[$].cycle));
      end
      if (finish == drain_dones[$].cycle) same_cycle++;
    end

    // The frame differs from the errors by stabilizers only, with no logical error
    trailer = trailer_at(first_trailer);
    injected_errors(experiment, errors_x, errors_z);
    if (syndrome_of(BASIS_X, trailer.frame_x ^ errors_x) != '0 || logical_parity(BASIS_X, trailer.frame_x ^ errors_x) ||
        syndrome_of(BASIS_Z, trailer.frame_z ^ errors_z) != '0 || logical_parity(BASIS_Z, trailer.frame_z ^ errors_z)) begin
      fail($sformatf("%s: frame X {%s} Z {%s} for errors X {%s} Z {%s}", what, qubit_list(trailer.frame_x),
                     qubit_list(trailer.frame_z), qubit_list(errors_x), qubit_list(errors_z)));
    end
  endtask

  task automatic test_last_union();
    int same_cycle;
    int chains;
    check_final_syndrome = 1'b1;
    same_cycle = 0;
    chains = 0;

    // Detectors 22 and 33 of basis X, whose only shortest path runs over qubits 50 and 62
    for (int round = 0; round < 22; round++) begin
      ufd_tb_case_experiment experiment;
      experiment = new_experiment(22);
      add_data_error(experiment, BASIS_X, 50, round);
      add_data_error(experiment, BASIS_X, 62, round);
      run_last_union(experiment, 2'b01, $sformatf("qubits 50 and 62 before round %0d", round), same_cycle);
      if (trailers[$].frame_x != experiment_frame(experiment, BASIS_X) || trailers[$].frame_z != '0) begin
        fail($sformatf("qubits 50 and 62 before round %0d: frame X {%s} Z {%s}", round,
                       qubit_list(trailers[$].frame_x), qubit_list(trailers[$].frame_z)));
      end
    end

    // Every chain of two spatial edges between detectors, in both bases
    for (int basis = 0; basis < 2; basis++) begin
      for (int det = 0; det < int'(DETECTORS); det++) begin
        for (int first_dir = 1; first_dir <= 4; first_dir++) begin
          for (int second_dir = 1; second_dir <= 4; second_dir++) begin
            ufd_tb_case_experiment experiment;
            int middle;
            int far;
            middle = spatial_neighbor(basis_e'(basis), det, first_dir);
            if (middle < 0) continue;
            far = spatial_neighbor(basis_e'(basis), middle, second_dir);
            if (far < 0 || far == det) continue;
            experiment = new_experiment(22);
            add_data_error(experiment, basis_e'(basis), edge_qubit(basis_e'(basis), det, first_dir), 8);
            add_data_error(experiment, basis_e'(basis), edge_qubit(basis_e'(basis), middle, second_dir), 8);
            run_last_union(experiment, (basis == 0) ? 2'b01 : 2'b10,
                           $sformatf("basis %s detectors %0d, %0d and %0d", basis_name(basis_e'(basis)), det,
                                     middle, far), same_cycle);
            chains++;
          end
        end
      end
    end
    $display("last union: %0d two-edge chains, %0d bases finished in the cycle of their last drain_done",
             chains, same_cycle);
    if (same_cycle == 0) fail("no basis finished in the cycle of its last drain_done");
    finish_test();
  endtask

  // A lone defect in the top layer of a normal window is the last thing its extraction pushes.
  // Every detector of both bases, so match_events on boundary edges and on the future edge both occur.
  task automatic test_top_layer_match();
    int future_matches;
    int push_to_done[int];
    check_final_syndrome = 1'b1;
    future_matches = 0;
    for (int basis = 0; basis < 2; basis++) begin
      for (int det = 0; det < int'(DETECTORS); det++) begin
        ufd_tb_case_experiment experiment;
        probe_event_t match_events[$];
        probe_event_t seeds[$];
        trailer_t trailer;
        int first_trailer;
        int dirs[$];
        int expected_dir;
        longint extract_done;
        string what;
        what = $sformatf("top layer, basis %s detector %0d", basis_name(basis_e'(basis)), det);
        experiment = new_experiment(33);
        add_measure_error(experiment, basis_e'(basis), det, 21);
        boundary_dirs(basis_e'(basis), det, dirs);
        expected_dir = (dirs.size() != 0) ? dirs[0] : int'(DIR_UP);
        probe_start();
        first_trailer = trailers.size();
        push_experiment(experiment, 0, experiment.rounds - 1, 1'b1);
        wait_outputs();
        probe_on = 1'b0;

        probe_select(PROBE_MATCH, 0, basis, match_events);
        if (match_events.size() != 1 || match_events[0].vertex != 21 * 64 + det || match_events[0].dir != expected_dir) begin
          fail($sformatf("%s: %0d match pushes in window 0, the first %s %s, expected (21,%0d) %s", what,
                         match_events.size(), (match_events.size() != 0) ? vertex_name(match_events[0].vertex) : "-",
                         (match_events.size() != 0) ? dir_name(match_events[0].dir) : "-", det,
                         dir_name(expected_dir)));
        end
        extract_done = probe_cycle(PROBE_EXTRACT_DONE, 0, basis, what);
        if (match_events[0].cycle > extract_done) fail($sformatf("%s: match pushed after extract_done", what));
        if (expected_dir == int'(DIR_UP)) future_matches++;
        push_to_done[int'(extract_done - match_events[0].cycle)]++;
        trailer = trailer_at(first_trailer);
        expect_frames(trailer, '0, '0, what);
        if (trailer.status != 32'd33) fail($sformatf("%s: trailer status %h", what, trailer.status));
      end
    end
    if (dut.u_tb_monitor.bases_aborted != 0) fail("a basis aborted");
    expect_reg(REG_CAPACITY_ERRS, 32'd0, "no capacity abort");
    $display("top layer: %0d experiments, %0d matched on the future edge", 2 * DETECTORS, future_matches);
    foreach (push_to_done[gap]) begin
      $display("top layer: %0d experiments pushed their match %0d cycles before extract_done",
               push_to_done[gap], gap);
    end
    finish_test();
  endtask

  // A capacity abort in one basis of window 0: the queue overflows during extraction (290
  // predecoder pairs in basis X) or during the first scan (four layers of basis Z all defects).
  // A misread across the commit boundary would leave a carry for window 1 if the basis finished.
  task automatic test_abort_window();
    ufd_tb_case_experiment experiment;
    basis_e aborted;
    basis_e clean;
    probe_phase_e phase;
    probe_event_t overflows[$];
    probe_event_t aborts[$];
    probe_event_t match_events[$];
    int experiment_index;
    int first_trailer;
    int first_window;
    bit carry_seen[2];
    trailer_t trailer;
    logic [31:0] flags;
    check_final_syndrome = 1'b1;
    experiment = new_experiment(55);
    case (variant)
      "extraction": begin
        int early[$];
        int late[$];
        aborted = BASIS_X;
        phase = PHASE_EXTRACT;
        early = '{0, 1, 2, 3, 4, 11, 12, 13, 14, 15, 21, 22, 23, 24, 25, 31, 32, 33, 34, 35, 41, 42, 43,
                  44, 45, 54, 55, 56, 57, 58};
        late = '{5, 6, 7, 8, 9, 16, 17, 18, 19, 26, 27, 28, 29, 36, 37, 38, 39, 46, 47, 48, 49, 59};
        for (int round = 0; round <= 20; round += 4) begin
          foreach (early[k]) add_measure_error(experiment, BASIS_X, early[k], round);
        end
        for (int round = 2; round <= 18; round += 4) begin
          foreach (late[k]) add_measure_error(experiment, BASIS_X, late[k], round);
        end
        add_data_error(experiment, BASIS_Z, 1, 3);
        add_measure_error(experiment, BASIS_Z, 12, 10);
      end
      "scan": begin
        aborted = BASIS_Z;
        phase = PHASE_SCAN;
        for (int det = 0; det < int'(DETECTORS); det++) begin
          add_measure_error(experiment, BASIS_Z, det, 5);
          add_measure_error(experiment, BASIS_Z, det, 7);
        end
        add_measure_error(experiment, BASIS_Z, 12, 10);
        add_data_error(experiment, BASIS_X, 44, 3);
        add_measure_error(experiment, BASIS_X, 33, 10);
      end
      default: fail($sformatf("abort variant '%s'", variant));
    endcase
    clean = (aborted == BASIS_X) ? BASIS_Z : BASIS_X;

    probe_start();
    experiment_index = int'(dut.u_tb_monitor.experiments_started);
    first_trailer = trailers.size();
    first_window = dut.u_tb_monitor.windows.size();
    push_experiment(experiment, 0, experiment.rounds - 1, 1'b1);
    wait_outputs();
    probe_on = 1'b0;

    // The overflow came in the intended phase of the intended basis, and aborted it
    probe_select(PROBE_OVERFLOW, 0, -1, overflows);
    probe_select(PROBE_ABORT, 0, -1, aborts);
    if (overflows.size() != 1 || overflows[0].basis != aborted || overflows[0].phase != phase) begin
      fail($sformatf("abort %s: %0d queue overflows in window 0, the first in basis %s phase %s", variant,
                     overflows.size(), (overflows.size() != 0) ? basis_name(overflows[0].basis) : "-",
                     (overflows.size() != 0) ? overflows[0].phase.name() : "-"));
    end
    if (aborts.size() != 1 || aborts[0].basis != aborted) fail($sformatf("abort %s: window 0 did not abort basis %s only",
                                                                         variant, basis_name(aborted)));
    if (!dut.u_tb_monitor.windows[first_window].aborted[aborted] ||
        dut.u_tb_monitor.windows[first_window].aborted[clean]) begin
      fail($sformatf("abort %s: window 0 aborts X %0d Z %0d", variant,
                     dut.u_tb_monitor.windows[first_window].aborted[0],
                     dut.u_tb_monitor.windows[first_window].aborted[1]));
    end
    for (int k = first_window + 2; k < dut.u_tb_monitor.windows.size(); k++) begin
      if (dut.u_tb_monitor.windows[k].aborted[0] || dut.u_tb_monitor.windows[k].aborted[1]) begin
        fail($sformatf("abort %s: window %0d aborted too", variant, k - first_window));
      end
    end
    probe_select(PROBE_MATCH, 0, int'(aborted), match_events);
    $display("abort %s: basis %s overflowed %0d cycles after its start, after %0d match pushes; window 1 aborts X %0d Z %0d",
             variant, basis_name(aborted),
             overflows[0].cycle - probe_cycle(PROBE_BASIS_START, 0, int'(aborted), "abort: basis start"),
             match_events.size(), dut.u_tb_monitor.windows[first_window+1].aborted[0],
             dut.u_tb_monitor.windows[first_window+1].aborted[1]);

    // Window 1 applies no carry of the aborted basis, and the other basis's carry is intact
    carry_seen = '{1'b0, 1'b0};
    foreach (dut.u_tb_monitor.carries[c]) begin
      carry_record_t record;
      det_row_t expected;
      record = dut.u_tb_monitor.carries[c];
      if (record.experiment != experiment_index || record.window != 1) continue;
      expected = '0;
      if (record.basis == clean) expected[(clean == BASIS_Z) ? 12 : 33] = 1'b1;
      if (record.carry != expected) begin
        fail($sformatf("abort %s: window 1 basis %s carry %h, expected %h", variant, basis_name(record.basis),
                       record.carry, expected));
      end
      carry_seen[record.basis] = 1'b1;
    end
    if (!carry_seen[0] || !carry_seen[1]) fail($sformatf("abort %s: window 1 applied no carry", variant));

    // Records, trailer and registers carry the abort
    trailer = trailer_at(first_trailer);
    if (!trailer.status[TRAILER_CAPACITY] || !trailer.record_error) begin
      fail($sformatf("abort %s: trailer status %h, error records %0d", variant, trailer.status,
                     trailer.record_error));
    end
    expect_reg(REG_CAPACITY_ERRS, 32'(dut.u_tb_monitor.bases_aborted), "aborted basis decodes");
    u_apb.read(REG_ERR_FLAGS, flags);
    if (!flags[FLAG_CAPACITY]) fail($sformatf("ERR_FLAGS %h without the capacity flag", flags));
    u_apb.write(REG_ERR_FLAGS, 32'hF);

    // Clean experiments afterwards
    first_trailer = trailers.size();
    run_clean_experiments(2, 33, 0.01);
    for (int k = first_trailer; k < trailers.size(); k++) begin
      if (trailers[k].status != 32'd33) fail($sformatf("clean experiment trailer status %h", trailers[k].status));
    end
    finish_test();
  endtask

  // A carry used up by the next window: that window makes no toggle, so the carry it passes on
  // must be zero
  task automatic test_carry_zero();
    ufd_tb_case_experiment experiment;
    probe_event_t toggles[$];
    int experiment_index;
    int first_trailer;
    int found;
    check_final_syndrome = 1'b1;
    experiment = new_experiment(55);
    add_measure_error(experiment, BASIS_X, 20, 10);
    add_measure_error(experiment, BASIS_Z, 20, 10);
    probe_start();
    experiment_index = int'(dut.u_tb_monitor.experiments_started);
    first_trailer = trailers.size();
    push_experiment(experiment, 0, experiment.rounds - 1, 1'b1);
    wait_outputs();
    probe_on = 1'b0;

    found = 0;
    foreach (dut.u_tb_monitor.carries[c]) begin
      carry_record_t record;
      det_row_t expected;
      record = dut.u_tb_monitor.carries[c];
      if (record.experiment != experiment_index) continue;
      expected = '0;
      if (record.window == 1) expected[20] = 1'b1;
      if (record.carry != expected) begin
        fail($sformatf("carry: window %0d basis %s carry %h, expected %h", record.window,
                       basis_name(record.basis), record.carry, expected));
      end
      found++;
    end
    if (found != 6) fail($sformatf("carry: %0d carries applied, expected 6", found));
    probe_select(PROBE_TOGGLE, 1, -1, toggles);
    if (toggles.size() != 0) fail($sformatf("carry: window 1 made %0d toggles", toggles.size()));
    expect_frames(trailer_at(first_trailer), '0, '0, "carry");
    finish_test();
  endtask

  // Test selection

  event test_start;
  bit   test_claimed;

  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("experiments=%d", experiments)) experiments = 20;
    if (!$value$plusargs("min_rounds=%d", min_rounds)) min_rounds = 1;
    if (!$value$plusargs("max_rounds=%d", max_rounds)) max_rounds = 22;
    if (!$value$plusargs("rounds=%d", total_rounds)) total_rounds = 2000;
    if (!$value$plusargs("exp_rounds=%d", experiment_rounds)) experiment_rounds = 1000;
    if (!$value$plusargs("p=%f", p_data)) p_data = 0.01;
    if (!$value$plusargs("q=%f", q_measure)) q_measure = p_data;
    if (!$value$plusargs("pred=%d", pred)) pred = -1;
    if (!$value$plusargs("weights=%s", weights)) weights = "";
    random_weights = $test$plusargs("random_weights");
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("stall_window=%d", stall_window)) stall_window = 0;
    paced = $test$plusargs("paced");
    if (!$value$plusargs("case=%s", case_path)) case_path = "";
    if (!$value$plusargs("variant=%s", variant)) variant = "";
    if (!$value$plusargs("reset_event=%s", reset_event)) reset_event = "";
    if (!$value$plusargs("reset_nth=%d", reset_nth)) reset_nth = 1;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 200_000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400_000_000;
    if (min_rounds < 1 || max_rounds < min_rounds) fail("bad +min_rounds/+max_rounds");

    // The stream modules set their defaults at time 0, so configure them after that
    #1;
    stimulus_state = mix_seed(seed, 4);
    check_final_syndrome = 1'b0;
    ufd_tb_continue_on_error();
    u_source.configure(seed, gap_percent, paced);
    u_sink.configure(seed, stall_percent, stall_window);
    u_apb.configure(seed);
    $display("test %s, seed %0d", test_name, seed);

    apply_reset(10);

    if (pred >= 0 || weights.len() != 0) begin
      cfg_t cfg;
      cfg = default_cfg();
      if (pred >= 0) cfg.predecoder_en = 1'(pred);
      if (weights.len() != 0) begin
        if (weights.len() != 3) fail("+weights takes three digits");
        cfg.weight_space = 2'(weights.substr(0, 0).atoi());
        cfg.weight_time = 2'(weights.substr(1, 1).atoi());
        cfg.weight_bound = 2'(weights.substr(2, 2).atoi());
      end
      write_cfg(cfg);
      $display("configuration: %s", cfg_name(cfg));
    end

    test_claimed = 1'b0;
    -> test_start;
    @(posedge clk);
    if (!test_claimed) fail($sformatf("unknown test '%s'", test_name));
  end

  // Every test runs in a process of its own. Verilator inlines all tasks of a process into one
  // C++ function, and one function holding every test took the compiler 25 minutes.
`define TB_TEST(name) \
  initial begin \
    @(test_start); \
    if (test_name == `"name`") begin \
      test_claimed = 1'b1; \
      test_``name(); \
    end \
  end

  `TB_TEST(random)
  `TB_TEST(back_to_back)
  `TB_TEST(backpressure)
  `TB_TEST(handoff_wait)
  `TB_TEST(final_inflight)
  `TB_TEST(framing)
  `TB_TEST(sequence)
  `TB_TEST(capacity)
  `TB_TEST(reset_idle)
  `TB_TEST(reset_phase)
  `TB_TEST(reset_peel_busy)
  `TB_TEST(reset_carry)
  `TB_TEST(reset_stalled)
  `TB_TEST(reset_first_cycle)
  `TB_TEST(reset_release)
  `TB_TEST(reset_read_at_edge)
  `TB_TEST(reset_pulse)
  `TB_TEST(regs_map)
  `TB_TEST(regs_status)
  `TB_TEST(regs_irq)
  `TB_TEST(regs_ctrl_midwindow)
  `TB_TEST(regs_same_cycle)
  `TB_TEST(regs_sampling)
  `TB_TEST(regs_back_to_back)
  `TB_TEST(case)
  `TB_TEST(round_wrap)
  `TB_TEST(latency_wrap)
  `TB_TEST(latency)
  `TB_TEST(accuracy)
  `TB_TEST(boundary_tie)
  `TB_TEST(trailer_race)
  `TB_TEST(made_up_race)
  `TB_TEST(last_union)
  `TB_TEST(top_layer_match)
  `TB_TEST(abort_window)
  `TB_TEST(carry_zero)

`undef TB_TEST

endmodule

bind ufd_top ufd_tb_window_monitor u_tb_monitor (
  .clk       (clk),
  .rst_n     (rst_n),
  .round_bus (round_bus),
  .ctrl      (ctrl),
  .row_bus   (row_bus),
  .seed_bus  (seed_bus),
  .match_push(match_push),
  .scan_push (scan_push),
  .attach_bus(attach_bus),
  .union_bus (union_bus),
  .toggle_bus(toggle_bus),
  .handoff   (handoff)
);
