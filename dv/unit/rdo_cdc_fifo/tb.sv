// Unit testbench of the crossing FIFO: two free-running clocks, random traffic, resets of either
// side at random times, and a scoreboard of the written entries
// The scoreboard and the timing records update at once inside the clocked and event blocks
/* verilator lint_off BLKSEQ */
// The clock half periods come from plusargs, so their delays are unknown at compile time
/* verilator lint_off ZERODLY */
// The power-up tests deposit raw values into the FIFO's phase registers
/* verilator lint_off ENUMVALUE */
module tb;
  import ufd_rdo_pkg::*;

  localparam int unsigned WIDTH = ENTRY_W;
  localparam int unsigned DEPTH = CDC_DEPTH;
  localparam int unsigned SEQ_W = 32;
  localparam real BOUND_SLOW_CYCLES = 24.0;
  localparam real BOUND_RISE_FE_CYCLES = 5.0;

  // Reset scenarios
  localparam int KIND_FE = 0;
  localparam int KIND_CORE = 1;
  localparam int KIND_BOTH = 2;
  localparam int KIND_MIXED = 4;

  // Power-up release orders
  localparam int RELEASE_TOGETHER = 0;
  localparam int RELEASE_CORE_FIRST = 1;
  localparam int RELEASE_FE_FIRST = 2;

  // Edges of the slower clock with both resets low in a power-up
  localparam int POWER_UP_HOLD = 6;

  typedef struct {
    logic [WIDTH-1:0] data;
    bit               doomed;
    bit               condemned;
  } written_t;

  logic             wr_clk;
  logic             wr_rst_n;
  logic             wr_valid;
  logic             wr_ready;
  logic [WIDTH-1:0] wr_data;
  logic             wr_flushing;
  logic             rd_clk;
  logic             rd_rst_n;
  logic             rd_valid;
  logic             rd_ready;
  logic [WIDTH-1:0] rd_data;
  logic             rd_flushing;
  logic             rd_cut;

  ufd_rdo_cdc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .wr_clk     (wr_clk),
      .wr_rst_n   (wr_rst_n),
      .wr_valid   (wr_valid),
      .wr_ready   (wr_ready),
      .wr_data    (wr_data),
      .wr_flushing(wr_flushing),
      .rd_clk     (rd_clk),
      .rd_rst_n   (rd_rst_n),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_data    (rd_data),
      .rd_flushing(rd_flushing),
      .rd_cut     (rd_cut)
  );

  // Settings
  string test_name;
  int    seed;
  real   fe_period;
  real   clk_period;
  real   fe_phase;
  real   clk_phase;
  real   slow_period;
  int    write_rate;
  int    read_rate;
  int    beats;
  int    scenarios;
  int    reset_kind;
  int    long_resets;
  int    errors;

  // Clocks, each with its own period and start phase
  initial begin
    wr_clk = 1'b0;
    #(fe_phase);
    forever #(fe_period / 2.0) wr_clk = !wr_clk;
  end

  initial begin
    rd_clk = 1'b0;
    #(clk_phase);
    forever #(clk_period / 2.0) rd_clk = !rd_clk;
  end

  function automatic void fail(string message);
    $display("ERROR at %0t: %s", $realtime, message);
    errors++;
  endfunction

  // Traffic, on only after the power-up flush
  bit                   traffic_on;
  bit                   reader_stalled;
  bit                   force_write;
  bit                   force_read;
  logic     [SEQ_W-1:0] next_seq;
  int                   written;
  int                   read_count;
  int                   occupancy;
  int                   max_occupancy;
  written_t             expected       [$];
  real                  last_wr_fall;
  real                  last_rd_rise;
  int                   cuts;
  int                   all_cuts;
  real                  last_cut;
  int                   wr_flush_ends;
  int                   rd_flush_ends;

  function automatic logic [WIDTH-1:0] new_entry(logic [SEQ_W-1:0] seq);
    logic [WIDTH-1:0] entry;
    for (int unsigned word = 0; word < WIDTH; word += 32) begin
      entry = (entry << 32) | WIDTH'($urandom);
    end
    entry[SEQ_W-1:0] = seq;
    return entry;
  endfunction

  // Writer: the payload holds while valid waits for ready
  always @(posedge wr_clk) begin
    if (traffic_on && wr_valid && wr_ready) begin
      written_t entry;
      entry.data = wr_data;
      entry.doomed = 1'b0;
      entry.condemned = rd_flushing && (last_rd_rise > last_wr_fall) && (last_rd_rise < $realtime);
      expected.push_back(entry);
      written++;
      occupancy++;
      if (occupancy > max_occupancy) begin
        max_occupancy = occupancy;
      end
      next_seq++;
      wr_data  <= new_entry(next_seq);
      wr_valid <= traffic_on && (force_write || (($urandom % 100) < write_rate));
    end else if (!wr_valid) begin
      wr_valid <= traffic_on && (force_write || (($urandom % 100) < write_rate));
    end
  end

  // Reader and scoreboard
  always @(posedge rd_clk) begin
    if (traffic_on && rd_valid && rd_ready && rd_rst_n) begin
      bit matched;
      matched = 1'b0;
      while (expected.size() != 0 && !matched) begin
        if (expected[0].data == rd_data) begin
          if (expected[0].condemned) begin
            fail($sformatf(
                 "entry %0d was read though a flush that started before it was written should drop it",
                 rd_data[SEQ_W-1:0]
                 ));
          end
          matched = 1'b1;
        end else if (expected[0].doomed) begin
          occupancy--;
        end else begin
          fail($sformatf(
               "read entry %0d, expected %0d, which no flush dropped",
               rd_data[SEQ_W-1:0],
               expected[0].data[SEQ_W-1:0]
               ));
          matched = 1'b1;
        end
        void'(expected.pop_front());
      end
      if (!matched) begin
        fail($sformatf("read entry %0d, which was never written or was dropped", rd_data[SEQ_W-1:0]
             ));
      end
      read_count++;
      occupancy--;
    end
    rd_ready <= force_read || (!reader_stalled && (($urandom % 100) < read_rate));
  end

  // A flush on the write side dooms every entry written before it. Once the write side has
  // finished that flush, the read side has joined it, so none of them can be read any more.
  always @(posedge wr_flushing) begin
    foreach (expected[index]) begin
      expected[index].doomed = 1'b1;
    end
  end

  always @(negedge wr_flushing) begin
    last_wr_fall = $realtime;
    while (expected.size() != 0 && expected[0].doomed) begin
      void'(expected.pop_front());
    end
    if (expected.size() != 0 && traffic_on) begin
      foreach (expected[index]) begin
        if (expected[index].doomed) begin
          fail("an entry written before a flush sits behind one written after it");
        end
      end
    end
  end

  // The read side stops at the start of its flush, so nothing written before can be read after
  always @(posedge rd_flushing) begin
    last_rd_rise = $realtime;
    expected.delete();
  end

  always @(posedge rd_clk) begin
    if (traffic_on && rd_cut) begin
      cuts++;
    end
    if (rd_cut) begin
      all_cuts++;
      last_cut = $realtime;
    end
  end

  // Falls of each side's flushing output, for the power-up and reset order tests
  always @(negedge wr_flushing) begin
    wr_flush_ends++;
  end

  always @(negedge rd_flushing) begin
    rd_flush_ends++;
  end

  // Occupancy seen from both ends, recounted after each flush
  always @(negedge rd_flushing) begin
    occupancy = expected.size();
  end

  // Reset registers, driven like the top's: low from the edge that samples the reset
  task automatic fe_reset(input int cycles, output real fall, output real rise);
    @(posedge wr_clk);
    wr_rst_n <= 1'b0;
    fall = $realtime;
    repeat (cycles) @(posedge wr_clk);
    wr_rst_n <= 1'b1;
    rise = $realtime;
    // A write attempt in the first cycles after the reset ends
    force_write = 1'b1;
    repeat (3) @(posedge wr_clk);
    force_write = 1'b0;
  endtask

  task automatic core_reset(input int cycles, output real fall, output real rise);
    @(posedge rd_clk);
    rd_rst_n <= 1'b0;
    fall = $realtime;
    repeat (cycles) @(posedge rd_clk);
    rd_rst_n <= 1'b1;
    rise = $realtime;
    force_read = 1'b1;
    repeat (3) @(posedge rd_clk);
    force_read = 1'b0;
  endtask

  function automatic int reset_length();
    if (long_resets == 0) begin
      return 1;
    end else if (long_resets == 1) begin
      return 2 + int'($urandom % 60);
    end
    return (($urandom % 2) == 0) ? 1 : 1 + int'($urandom % 40);
  endfunction

  // Waits for the end of every flush and checks it against the bound after the last reset
  task automatic wait_flush_end(input real reset_end, input string label);
    real done;
    wait (!wr_flushing && !rd_flushing);
    done = $realtime;
    if (done - reset_end > BOUND_SLOW_CYCLES * slow_period) begin
      fail($sformatf(
           "%s: flush ended %.1f slow cycles after the reset ended",
           label,
           (done - reset_end) / slow_period
           ));
    end
    $display("%s: flush ended %.2f slow cycles after the reset ended", label,
             (done - reset_end) / slow_period);
  endtask

  task automatic fe_alone();
    real fall;
    real rise;
    real ready_back;
    int  cuts_before;
    cuts_before = cuts;
    fe_reset(reset_length(), fall, rise);
    wait (!wr_flushing);
    #1;
    ready_back = $realtime - 1;
    if (!wr_ready) begin
      fail("result ready did not return with the end of the flush");
    end
    if (ready_back - (rise + fe_period) > BOUND_SLOW_CYCLES * slow_period) begin
      fail($sformatf(
           "ready returned %.1f slow cycles after the front-end reset",
           (ready_back - (rise + fe_period)) / slow_period
           ));
    end
    $display("fe reset of %0d cycles: ready back %.2f slow cycles after G+1",
             int'((rise - fall) / fe_period), (ready_back - (rise + fe_period)) / slow_period);
    wait_flush_end(rise + fe_period, "fe reset");
    if (cuts != cuts_before + 1) begin
      fail($sformatf("%0d cuts for one front-end reset", cuts - cuts_before));
    end
  endtask

  task automatic core_alone();
    real fall;
    real rise;
    real flushing_rise;
    int  cuts_before;
    cuts_before = cuts;
    fork
      core_reset(reset_length(), fall, rise);
      begin
        wait (wr_flushing);
        flushing_rise = $realtime;
      end
    join
    if (flushing_rise - (fall + clk_period) > BOUND_RISE_FE_CYCLES * fe_period) begin
      fail($sformatf(
           "write side flushing rose %.1f fe cycles after R+1",
           (flushing_rise - (fall + clk_period)) / fe_period
           ));
    end
    $display("core reset: write side flushing %.2f fe cycles after R+1, %.2f after R",
             (flushing_rise - (fall + clk_period)) / fe_period, (flushing_rise - fall) / fe_period);
    wait_flush_end(rise + clk_period, "core reset");
    if (cuts != cuts_before) begin
      fail("a cut for a core reset");
    end
  endtask

  // Both sides, the second starting while the first is still low
  task automatic both_overlapping();
    real fe_fall;
    real fe_rise;
    real core_fall;
    real core_rise;
    int  fe_cycles;
    int  core_cycles;
    bit  fe_first;
    fe_cycles = reset_length();
    core_cycles = reset_length();
    fe_first = ($urandom % 2) == 0;
    fork
      begin
        if (!fe_first) begin
          @(posedge rd_clk);
          repeat ($urandom % core_cycles) @(posedge wr_clk);
        end
        fe_reset(fe_cycles, fe_fall, fe_rise);
      end
      begin
        if (fe_first) begin
          @(posedge wr_clk);
          repeat ($urandom % fe_cycles) @(posedge rd_clk);
        end
        core_reset(core_cycles, core_fall, core_rise);
      end
    join
    $display("both resets, front end from %.0f to %.0f, core from %.0f to %.0f", fe_fall, fe_rise,
             core_fall, core_rise);
    wait_flush_end(
        ((fe_rise + fe_period) > (core_rise + clk_period)) ? fe_rise + fe_period :
                   core_rise + clk_period,
        "both resets");
  endtask

  // A second reset of either side while the flush of the first is under way
  task automatic during_flush();
    real fall;
    real rise;
    real second_fall;
    real second_rise;
    bit  first_fe;
    bit  second_fe;
    int  delay;
    first_fe = ($urandom % 2) == 0;
    second_fe = ($urandom % 2) == 0;
    delay = int'($urandom % 24);
    fork
      begin
        if (first_fe) begin
          fe_reset(reset_length(), fall, rise);
        end else begin
          core_reset(reset_length(), fall, rise);
        end
      end
      begin
        wait (wr_flushing || rd_flushing);
        repeat (delay) @(posedge rd_clk);
        if (!wr_flushing && !rd_flushing) begin
          $display("second reset after the flush had ended");
        end
        if (second_fe) begin
          fe_reset(reset_length(), second_fall, second_rise);
          second_rise += fe_period;
        end else begin
          core_reset(reset_length(), second_fall, second_rise);
          second_rise += clk_period;
        end
      end
    join
    rise += first_fe ? fe_period : clk_period;
    $display("first reset from %.0f to %.0f, second from %.0f", fall, rise, second_fall);
    wait_flush_end((rise > second_rise) ? rise : second_rise, "reset during a flush");
  endtask


  // Power-up from a chosen phase and pending flag on each side, with every other flop of the
  // handshake, pointers and synchronizers at random values, both resets low for POWER_UP_HOLD
  // edges of the slower clock and then released in the given order. Exactly one flush must end
  // on each side after the later release, and no cut is reported.
  task automatic deposit_state(input logic [1:0] wr_phase, input bit wr_pending,
                               input logic [1:0] rd_phase, input bit rd_pending);
    logic [18:0] bits;
    bits = 19'($urandom);
    force u_fifo.wr_phase_q = wr_phase;
    force u_fifo.wr_pending_q = wr_pending;
    force u_fifo.rd_phase_q = rd_phase;
    force u_fifo.rd_pending_q = rd_pending;
    force u_fifo.wr_gray_q = 4'($urandom);
    force u_fifo.rd_gray_q = 4'($urandom);
    force u_fifo.wr_up_q = bits[0];
    force u_fifo.wr_up_early_q = bits[1];
    force u_fifo.rd_up_q = bits[2];
    force u_fifo.rd_up_early_q = bits[3];
    force u_fifo.wr_age_q = 3'(bits[6:4]);
    force u_fifo.rd_age_q = 3'(bits[9:7]);
    force u_fifo.wr_ready_q = bits[10];
    force u_fifo.wr_flushing_q = bits[11];
    force u_fifo.rd_valid_q = bits[12];
    force u_fifo.rd_flushing_q = bits[13];
    force u_fifo.rd_cut_q = bits[14];
    force u_fifo.u_wr_phase_sync.meta_q = 2'($urandom);
    force u_fifo.u_wr_phase_sync.q = 2'($urandom);
    force u_fifo.u_rd_phase_sync.meta_q = 2'($urandom);
    force u_fifo.u_rd_phase_sync.q = 2'($urandom);
    force u_fifo.u_wr_gray_sync.meta_q = 4'($urandom);
    force u_fifo.u_wr_gray_sync.q = 4'($urandom);
    force u_fifo.u_rd_gray_sync.meta_q = 4'($urandom);
    force u_fifo.u_rd_gray_sync.q = 4'($urandom);
    force u_fifo.u_wr_up_sync.meta_q = bits[15];
    force u_fifo.u_wr_up_sync.q = bits[16];
    force u_fifo.u_rd_up_sync.meta_q = bits[17];
    force u_fifo.u_rd_up_sync.q = bits[18];
    #1;
    release u_fifo.wr_phase_q;
    release u_fifo.wr_pending_q;
    release u_fifo.rd_phase_q;
    release u_fifo.rd_pending_q;
    release u_fifo.wr_gray_q;
    release u_fifo.rd_gray_q;
    release u_fifo.wr_up_q;
    release u_fifo.wr_up_early_q;
    release u_fifo.rd_up_q;
    release u_fifo.rd_up_early_q;
    release u_fifo.wr_age_q;
    release u_fifo.rd_age_q;
    release u_fifo.wr_ready_q;
    release u_fifo.wr_flushing_q;
    release u_fifo.rd_valid_q;
    release u_fifo.rd_flushing_q;
    release u_fifo.rd_cut_q;
    release u_fifo.u_wr_phase_sync.meta_q;
    release u_fifo.u_wr_phase_sync.q;
    release u_fifo.u_rd_phase_sync.meta_q;
    release u_fifo.u_rd_phase_sync.q;
    release u_fifo.u_wr_gray_sync.meta_q;
    release u_fifo.u_wr_gray_sync.q;
    release u_fifo.u_rd_gray_sync.meta_q;
    release u_fifo.u_rd_gray_sync.q;
    release u_fifo.u_wr_up_sync.meta_q;
    release u_fifo.u_wr_up_sync.q;
    release u_fifo.u_rd_up_sync.meta_q;
    release u_fifo.u_rd_up_sync.q;
  endtask

  task automatic power_up_from(input logic [1:0] wr_phase, input bit wr_pending,
                               input logic [1:0] rd_phase, input bit rd_pending,
                               input int release_order);
    string label;
    real   later_release;
    real   settle;
    int    cuts_before;
    int    wr_ends_before;
    int    rd_ends_before;
    int    lag;
    label = $sformatf("power-up from phases %0d/%0d, pending %0d/%0d", wr_phase, rd_phase,
                      wr_pending, rd_pending);

    // Both resets low, then the random state, away from either clock edge
    @(posedge wr_clk);
    wr_rst_n <= 1'b0;
    @(posedge rd_clk);
    rd_rst_n <= 1'b0;
    @(posedge wr_clk);
    #1;
    deposit_state(wr_phase, wr_pending, rd_phase, rd_pending);

    // A cut flop that starts set means nothing while the core is in reset
    @(posedge rd_clk);
    #1;
    cuts_before = all_cuts;
    #(POWER_UP_HOLD * slow_period);

    // Release in the chosen order, each reset register rising at an edge of its own clock
    lag = 1 + int'($urandom % 20);
    case (release_order)
      RELEASE_CORE_FIRST: begin
        @(posedge rd_clk);
        rd_rst_n <= 1'b1;
        repeat (lag) @(posedge wr_clk);
        wr_rst_n <= 1'b1;
      end
      RELEASE_FE_FIRST: begin
        @(posedge wr_clk);
        wr_rst_n <= 1'b1;
        repeat (lag) @(posedge rd_clk);
        rd_rst_n <= 1'b1;
      end
      default: begin
        fork
          begin
            @(posedge wr_clk);
            wr_rst_n <= 1'b1;
          end
          begin
            @(posedge rd_clk);
            rd_rst_n <= 1'b1;
          end
        join
      end
    endcase
    later_release  = $realtime;
    wr_ends_before = wr_flush_ends;
    rd_ends_before = rd_flush_ends;

    // The flush is still under way when the later reset ends
    #1;
    if (!wr_flushing || !rd_flushing) begin
      fail($sformatf("%s: a flush had ended before the later reset did", label));
    end

    // It ends once on each side within the bound, and nothing starts again
    settle = later_release + (BOUND_SLOW_CYCLES + 2.0) * slow_period;
    while ((wr_flushing || rd_flushing) && ($realtime <= settle)) begin
      @(posedge wr_clk or posedge rd_clk);
    end
    if (wr_flushing || rd_flushing) begin
      fail($sformatf(
           "%s: flush still running %.1f slow cycles after the later reset",
           label,
           ($realtime - later_release) / slow_period
           ));
    end
    #(20.0 * slow_period);
    if (wr_flush_ends != wr_ends_before + 1 || rd_flush_ends != rd_ends_before + 1) begin
      fail($sformatf(
           "%s: %0d write and %0d read flushes ended, one each expected",
           label,
           wr_flush_ends - wr_ends_before,
           rd_flush_ends - rd_ends_before
           ));
    end
    if (all_cuts != cuts_before) begin
      fail($sformatf("%s: %0d cuts reported", label, all_cuts - cuts_before));
    end
    if (wr_ready !== 1'b1 || rd_valid !== 1'b0) begin
      fail($sformatf("%s: not empty and ready afterwards", label));
    end
  endtask

  // Every phase and pending flag of both sides, several times with other random contents
  task automatic run_power_up_states();
    int release_order;
    int rounds;
    if (!$value$plusargs("release=%d", release_order)) release_order = RELEASE_TOGETHER;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 3;
    traffic_on = 1'b0;
    repeat (rounds) begin
      for (int wr_state = 0; wr_state < 8; wr_state++) begin
        for (int rd_state = 0; rd_state < 8; rd_state++) begin
          power_up_from(2'(wr_state), wr_state[2], 2'(rd_state), rd_state[2], release_order);
        end
      end
    end
    $display("%0d power-ups, release order %0d", rounds * 64, release_order);
    expected.delete();
    occupancy = 0;
    @(posedge wr_clk);
    traffic_on = 1'b1;
    beats = 2000;
    run_traffic();
  endtask

  // A one-cycle front-end reset with a core reset following at each offset of 0 to 10 read
  // cycles. A cut may come only before the core reset reaches the read side, and at most one.
  task automatic run_fe_then_core();
    for (int offset = 0; offset <= 10; offset++) begin
      for (int length = 1; length <= 3; length += 2) begin
        real core_fall;
        real core_rise;
        real fe_fall;
        real fe_rise;
        real reset_end;
        int  cuts_before;
        repeat (20 + int'($urandom % 40)) @(posedge rd_clk);
        cuts_before = all_cuts;
        last_cut = 0.0;
        fork
          fe_reset(1, fe_fall, fe_rise);
          begin
            @(posedge wr_clk);
            repeat (offset) @(posedge rd_clk);
            core_reset(length, core_fall, core_rise);
          end
        join
        reset_end = core_rise + clk_period;
        if (fe_rise + fe_period > reset_end) begin
          reset_end = fe_rise + fe_period;
        end
        wait_flush_end(reset_end, $sformatf("core reset %0d read cycles after the fe reset", offset
                       ));
        if (all_cuts > cuts_before + 1) begin
          fail($sformatf(
               "offset %0d: %0d cuts for one front-end reset", offset, all_cuts - cuts_before));
        end
        // The read side samples the core reset at the edge after core_fall, and a cut that it
        // registers is seen here one edge later
        if (all_cuts > cuts_before && last_cut > core_fall + 1.5 * clk_period) begin
          fail($sformatf(
               "offset %0d: cut %.1f read cycles after the core reset began",
               offset,
               (last_cut - core_fall) / clk_period
               ));
        end
        $display("offset %0d length %0d: fe reset at %.0f, core reset at %.0f, %0d cuts", offset,
                 length, fe_fall, core_fall, all_cuts - cuts_before);
      end
    end
  endtask

  // Tests
  task automatic run_traffic();
    wait (written >= beats);
  endtask

  task automatic run_full();
    repeat (beats / 100) begin
      reader_stalled = 1'b1;
      repeat (4 * DEPTH + int'($urandom % 40)) @(posedge rd_clk);
      if (occupancy != int'(DEPTH)) begin
        fail($sformatf("%0d entries held with the reader stalled", occupancy));
      end
      if (wr_ready) begin
        fail("ready high with a full FIFO");
      end
      if (!rd_valid) begin
        fail("valid low with a full FIFO");
      end
      reader_stalled = 1'b0;
      repeat (int'($urandom % 80)) @(posedge rd_clk);
    end
    if (max_occupancy != int'(DEPTH)) begin
      fail($sformatf("occupancy reached %0d", max_occupancy));
    end
  endtask

  // Full rate: the slower side must move one entry every one of its cycles
  task automatic run_rate();
    int moved;
    int cycles;
    write_rate = 100;
    read_rate  = 100;
    repeat (50) @(posedge wr_clk);
    cycles = 1000;
    // Counts are sampled just after an edge, once the clocked blocks of that edge have run
    if (fe_period > clk_period) begin
      @(posedge wr_clk);
      #1;
      moved = written;
      repeat (cycles) @(posedge wr_clk);
      #1;
      moved = written - moved;
    end else begin
      @(posedge rd_clk);
      #1;
      moved = read_count;
      repeat (cycles) @(posedge rd_clk);
      #1;
      moved = read_count - moved;
    end
    $display("%0d entries in %0d cycles of the slower side", moved, cycles);
    if (moved != cycles) begin
      fail("the slower side does not move one entry a cycle");
    end
  endtask

  task automatic run_resets();
    for (int scenario = 0; scenario < scenarios; scenario++) begin
      int kind;
      repeat (20 + int'($urandom % 300)) @(posedge rd_clk);
      kind = (reset_kind == KIND_MIXED) ? int'($urandom % 4) : reset_kind;
      case (kind)
        KIND_FE:   fe_alone();
        KIND_CORE: core_alone();
        KIND_BOTH: both_overlapping();
        default:   during_flush();
      endcase
      repeat (int'($urandom % 5)) @(posedge rd_clk);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "traffic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("fe_period=%f", fe_period)) fe_period = 8000.0;
    if (!$value$plusargs("clk_period=%f", clk_period)) clk_period = 15625.0;
    if (!$value$plusargs("fe_phase=%f", fe_phase)) fe_phase = 1000.0;
    if (!$value$plusargs("clk_phase=%f", clk_phase)) clk_phase = 3000.0;
    if (!$value$plusargs("write_rate=%d", write_rate)) write_rate = 70;
    if (!$value$plusargs("read_rate=%d", read_rate)) read_rate = 70;
    if (!$value$plusargs("beats=%d", beats)) beats = 20000;
    if (!$value$plusargs("scenarios=%d", scenarios)) scenarios = 60;
    if (!$value$plusargs("kind=%d", reset_kind)) reset_kind = KIND_MIXED;
    if (!$value$plusargs("long=%d", long_resets)) long_resets = 2;
    void'($urandom(seed));
    slow_period = (fe_period > clk_period) ? fe_period : clk_period;
    errors = 0;
    traffic_on = 1'b0;
    reader_stalled = 1'b0;
    force_write = 1'b0;
    force_read = 1'b0;
    next_seq = '0;
    wr_data = new_entry('0);
    wr_valid = 1'b0;
    rd_ready = 1'b0;
    last_wr_fall = 0.0;
    last_rd_rise = 0.0;
    all_cuts = 0;
    last_cut = 0.0;
    wr_flush_ends = 0;
    rd_flush_ends = 0;

    // Power-up: both resets low from the start, released in random order
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    fork
      begin
        repeat (10 + int'($urandom % 20)) @(posedge wr_clk);
        wr_rst_n <= 1'b1;
      end
      begin
        repeat (10 + int'($urandom % 20)) @(posedge rd_clk);
        rd_rst_n <= 1'b1;
      end
    join
    repeat (2) @(posedge rd_clk);
    wait_flush_end($realtime, "power-up");
    if (wr_ready !== 1'b1 || rd_valid !== 1'b0) begin
      fail("not empty and ready after the power-up flush");
    end
    expected.delete();
    occupancy = 0;
    cuts = 0;
    @(posedge wr_clk);
    traffic_on = 1'b1;

    case (test_name)
      "traffic": run_traffic();
      "full":    run_full();
      "rate":    run_rate();
      "resets":  run_resets();
      "power_up_states": run_power_up_states();
      "fe_then_core": run_fe_then_core();
      default:   fail({"unknown test ", test_name});
    endcase

    // Drain, then every entry written after the last flush must have come out
    write_rate = 0;
    reader_stalled = 1'b0;
    read_rate = 100;
    repeat (10) @(posedge wr_clk);
    repeat (4 * DEPTH + 10) @(posedge rd_clk);
    if (expected.size() != 0 && !expected[0].doomed) begin
      fail($sformatf("%0d entries never came out", expected.size()));
    end
    $display("%0d written, %0d read, %0d cuts", written, read_count, cuts);
    if (read_count == 0) begin
      fail("nothing was read");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd20_000_000_000);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule
