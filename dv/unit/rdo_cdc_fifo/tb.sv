// Unit testbench of the crossing FIFO: two free-running clocks, random traffic, resets of either
// side at random times, power-ups from random flop contents, and a scoreboard of the written
// entries
// The scoreboard and the timing records update at once inside the clocked and event blocks
/* verilator lint_off BLKSEQ */
// The clock half periods come from plusargs, so their delays are unknown at compile time
/* verilator lint_off ZERODLY */
module tb;
  import ufd_rdo_pkg::*;

  localparam int unsigned WIDTH = ENTRY_W;
  localparam int unsigned DEPTH = CDC_DEPTH;
  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;
  localparam int unsigned SEQ_W = 32;
  localparam real BOUND_SLOW_CYCLES = 28.0;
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

  // Flush figures
  localparam int FIGURE_NONE = 0;
  localparam int FIGURE_ONE_SIDE = 1;
  localparam int FIGURE_OVERLAP = 2;
  localparam int FIGURE_POWER_UP = 3;

  // Closest approach of the other clock's edge to a deposit, in ps
  localparam real EDGE_MARGIN = 100.0;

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

  // Clocks, each with its own period and start phase, once the plusargs are read
  bit settings_read;

  initial begin
    wr_clk = 1'b0;
    wait (settings_read);
    #(fe_phase);
    forever #(fe_period / 2.0) wr_clk = !wr_clk;
  end

  initial begin
    rd_clk = 1'b0;
    wait (settings_read);
    #(clk_phase);
    forever #(clk_period / 2.0) rd_clk = !rd_clk;
  end

  // The checker's rules hold once each side has sampled its reset, so it waits out the first
  // edges of each clock
  task automatic wait_out_checker();
    fork
      repeat (2) @(posedge wr_clk);
      repeat (2) @(posedge rd_clk);
    join
    $asserton(0, u_fifo);
  endtask

  initial begin
    $assertoff(0, u_fifo);
    wait (settings_read);
    wait_out_checker();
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
  int                   wr_flush_starts;
  int                   rd_flush_starts;
  real                  wr_flush_end_time;
  real                  rd_flush_end_time;
  int                   cut_rises;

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

  always @(posedge rd_cut) begin
    cut_rises++;
  end

  // Starts and ends of each side's flush
  always @(posedge wr_flushing) begin
    wr_flush_starts++;
  end

  always @(posedge rd_flushing) begin
    rd_flush_starts++;
  end

  always @(negedge wr_flushing) begin
    wr_flush_ends++;
    wr_flush_end_time = $realtime;
  end

  always @(negedge rd_flushing) begin
    rd_flush_ends++;
    rd_flush_end_time = $realtime;
  end

  // Occupancy seen from both ends, recounted after each flush
  always @(negedge rd_flushing) begin
    occupancy = expected.size();
  end

  // Edge times, to place a power-up deposit between edges
  real wr_edge_last;
  real rd_edge_last;

  always @(posedge wr_clk) begin
    wr_edge_last = $realtime;
  end

  always @(posedge rd_clk) begin
    rd_edge_last = $realtime;
  end

  // Cuts, counted by the cycle of the read side. A cut comes in the first cycle of the read
  // side's flush, right after the last cycle in which it could read.
  bit cut_watch;
  int rd_cycle;
  int last_read_cycle;
  bit rd_flushing_before;
  int cuts_after_read;

  always @(posedge rd_clk) begin
    rd_cycle++;
    if (rd_valid && rd_ready && rd_rst_n) begin
      last_read_cycle = rd_cycle;
    end
    if (cut_watch && rd_cut) begin
      if (rd_flushing_before || !rd_flushing) begin
        fail($sformatf(
             "cut in a cycle with read side flushing %0b, after a cycle with %0b",
             rd_flushing,
             rd_flushing_before
             ));
      end
      if (last_read_cycle == rd_cycle) begin
        fail("a read in the cycle of the cut");
      end
      if (last_read_cycle == rd_cycle - 1) begin
        cuts_after_read++;
      end
    end
    rd_flushing_before = rd_flushing;
  end

  // Arrivals of the write side's hold or request at the read side, by what the read side was
  // doing
  bit wr_request_seen_before;
  int arrivals_in_reset;
  int arrivals_flushing;
  int arrivals_running;

  always @(posedge rd_clk) begin
    if ((u_fifo.wr_hold_seen || u_fifo.wr_request_seen) && !wr_request_seen_before) begin
      if (!rd_rst_n) begin
        arrivals_in_reset++;
      end else if (rd_flushing) begin
        arrivals_flushing++;
      end else begin
        arrivals_running++;
      end
    end
    wr_request_seen_before = u_fifo.wr_hold_seen || u_fifo.wr_request_seen;
  end

  // Power-up watch. Each side must flush from the first edge that samples its reset after the
  // deposit for as long as either reset is low, checked in mid-cycle.
  bit power_up_watch;
  int wr_low_edges;
  int rd_low_edges;

  always @(posedge wr_clk) begin
    if (power_up_watch && !wr_rst_n) begin
      wr_low_edges++;
    end
  end

  always @(posedge rd_clk) begin
    if (power_up_watch && !rd_rst_n) begin
      rd_low_edges++;
    end
  end

  always @(negedge wr_clk) begin
    if (power_up_watch && wr_low_edges > 0 && (!wr_rst_n || !rd_rst_n) && !wr_flushing) begin
      fail("write side not flushing at power-up while a reset is low");
    end
  end

  always @(negedge rd_clk) begin
    if (power_up_watch && rd_low_edges > 0 && (!wr_rst_n || !rd_rst_n) && !rd_flushing) begin
      fail("read side not flushing at power-up while a reset is low");
    end
  end

  // One look at a side's flushing output in mid-cycle, at the first falling edge of its clock
  // from a given time on
  bit  probe_armed;
  bit  probe_on_wr;
  real probe_at;
  bit  probe_value;

  always @(negedge wr_clk) begin
    if (probe_armed && probe_on_wr && $realtime >= probe_at) begin
      probe_value = wr_flushing;
      probe_armed = 1'b0;
    end
  end

  always @(negedge rd_clk) begin
    if (probe_armed && !probe_on_wr && $realtime >= probe_at) begin
      probe_value = rd_flushing;
      probe_armed = 1'b0;
    end
  end

  // Worst flush figures, in slow cycles after edge G + 1 or H + 1, and fe cycles after R + 1
  real worst_one_side;
  real worst_overlap;
  real worst_power_up;
  real worst_fe_rise;

  function automatic void note_figure(input int figure, input real value);
    case (figure)
      FIGURE_ONE_SIDE: if (value > worst_one_side) worst_one_side = value;
      FIGURE_OVERLAP:  if (value > worst_overlap) worst_overlap = value;
      FIGURE_POWER_UP: if (value > worst_power_up) worst_power_up = value;
      default: ;
    endcase
  endfunction

  // Reset registers, driven like the top's: low from the edge that samples the reset
  task automatic fe_register(input int cycles, output real fall, output real rise);
    @(posedge wr_clk);
    wr_rst_n <= 1'b0;
    fall = $realtime;
    repeat (cycles) @(posedge wr_clk);
    wr_rst_n <= 1'b1;
    rise = $realtime;
  endtask

  task automatic core_register(input int cycles, output real fall, output real rise);
    @(posedge rd_clk);
    rd_rst_n <= 1'b0;
    fall = $realtime;
    repeat (cycles) @(posedge rd_clk);
    rd_rst_n <= 1'b1;
    rise = $realtime;
  endtask

  // The same, with a write or read attempt in the first cycles after the reset ends
  task automatic fe_reset(input int cycles, output real fall, output real rise);
    fe_register(cycles, fall, rise);
    force_write = 1'b1;
    repeat (3) @(posedge wr_clk);
    force_write = 1'b0;
  endtask

  task automatic core_reset(input int cycles, output real fall, output real rise);
    core_register(cycles, fall, rise);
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

  function automatic real later(input real first, input real second);
    return (first > second) ? first : second;
  endfunction

  // Waits for the end of every flush and checks it against the bound after the last reset
  task automatic wait_flush_end(input real reset_end, input string label, input int figure);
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
    note_figure(figure, (done - reset_end) / slow_period);
    $display("%s: flush ended %.2f slow cycles after the reset ended", label,
             (done - reset_end) / slow_period);
  endtask

  // Waits until neither side flushes, then lets the read side run for a few cycles
  task automatic wait_idle();
    wait (!wr_flushing && !rd_flushing);
    repeat (4) @(posedge rd_clk);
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
    wait_flush_end(rise + fe_period, "fe reset", FIGURE_ONE_SIDE);
    if (cuts != cuts_before + 1) begin
      fail($sformatf("%0d cuts for one front-end reset", cuts - cuts_before));
    end
  endtask

  task automatic core_alone();
    real fall;
    real rise;
    real flushing_rise;
    real delay;
    int  cuts_before;
    cuts_before = cuts;
    fork
      core_reset(reset_length(), fall, rise);
      begin
        wait (wr_flushing);
        flushing_rise = $realtime;
      end
    join
    delay = (flushing_rise - (fall + clk_period)) / fe_period;
    if (delay > BOUND_RISE_FE_CYCLES) begin
      fail($sformatf("write side flushing rose %.1f fe cycles after R+1", delay));
    end
    if (delay > worst_fe_rise) begin
      worst_fe_rise = delay;
    end
    $display("core reset: write side flushing %.2f fe cycles after R+1, %.2f after R", delay,
             (flushing_rise - fall) / fe_period);
    wait_flush_end(rise + clk_period, "core reset", FIGURE_ONE_SIDE);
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
    wait_flush_end(later(fe_rise + fe_period, core_rise + clk_period), "both resets",
                   FIGURE_OVERLAP);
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
    wait_flush_end(later(rise, second_rise), "reset during a flush", FIGURE_OVERLAP);
  endtask

  // A second reset of one side (+side=0 front end, 1 core) while that side still flushes from
  // the first. That side's flushing output must stay high throughout, and the other side must
  // take up the new request, whether it was still flushing or had already finished and run.
  // The delay after the first reset goes up to the longest flush seen so far, so some second
  // resets land on the last edge of the flush and start a flush of their own.
  task automatic run_join();
    int side;
    int span;
    int joined;
    int rejoined;
    int missed;
    int late;
    if (!$value$plusargs("side=%d", side)) side = 0;
    span = 8;
    joined = 0;
    rejoined = 0;
    missed = 0;
    late = 0;
    for (int scenario = 0; scenario < scenarios; scenario++) begin
      real   first_fall;
      real   first_rise;
      real   second_fall;
      real   second_rise;
      real   own_period;
      real   other_period;
      real   flush_length;
      int    delay;
      int    length;
      int    cuts_before;
      int    rd_starts_before;
      int    own_ends_before;
      int    other_ends_before;
      int    own_ends;
      int    other_ends;
      bit    still_flushing;
      bit    hit;
      string label;
      own_period = (side == 0) ? fe_period : clk_period;
      other_period = (side == 0) ? clk_period : fe_period;
      repeat (20 + int'($urandom % 200)) @(posedge rd_clk);
      wait_idle();
      cuts_before = all_cuts;
      rd_starts_before = rd_flush_starts;
      own_ends_before = (side == 0) ? wr_flush_ends : rd_flush_ends;
      other_ends_before = (side == 0) ? rd_flush_ends : wr_flush_ends;

      // First reset
      if (side == 0) begin
        fe_register(reset_length(), first_fall, first_rise);
      end else begin
        core_register(reset_length(), first_fall, first_rise);
      end

      // Second reset, if the flush is still under way in the cycle before its first edge
      delay = int'($urandom % (span + 1));
      still_flushing = 1'b0;
      if (side == 0) begin
        repeat (delay) @(posedge wr_clk);
        @(posedge wr_clk);
        if (wr_flushing) begin
          wr_rst_n <= 1'b0;
          still_flushing = 1'b1;
        end
      end else begin
        repeat (delay) @(posedge rd_clk);
        @(posedge rd_clk);
        if (rd_flushing) begin
          rd_rst_n <= 1'b0;
          still_flushing = 1'b1;
        end
      end
      second_fall = $realtime;
      if (!still_flushing) begin
        late++;
        continue;
      end

      // The request goes out once the other side no longer acknowledges an earlier one, and
      // reaches the other side two of its edges later
      probe_on_wr = (side != 0);
      probe_at = 1.0e30;
      probe_armed = 1'b1;
      fork
        begin
          if (side == 0) begin
            do @(posedge wr_clk); while (!u_fifo.wr_request);
          end else begin
            do @(posedge rd_clk); while (!u_fifo.rd_request);
          end
          probe_at = $realtime + 3.5 * other_period;
        end
      join_none
      #1;
      hit = (side == 0) ? wr_flushing : rd_flushing;
      length = reset_length();
      if (side == 0) begin
        repeat (length) @(posedge wr_clk);
        wr_rst_n <= 1'b1;
      end else begin
        repeat (length) @(posedge rd_clk);
        rd_rst_n <= 1'b1;
      end
      second_rise = $realtime;
      label = $sformatf("join %0d, first reset %.0f to %.0f, second %0d edges later", scenario,
                        first_fall, first_rise, delay);
      wait_flush_end(second_rise + own_period, label, FIGURE_OVERLAP);
      flush_length = ((side == 0 ? wr_flush_end_time : rd_flush_end_time) - second_rise) /
          own_period;
      if (int'(flush_length) > span) begin
        span = int'(flush_length);
      end
      wait (!probe_armed);
      #(10.0 * slow_period);
      own_ends = ((side == 0) ? wr_flush_ends : rd_flush_ends) - own_ends_before;
      other_ends = ((side == 0) ? rd_flush_ends : wr_flush_ends) - other_ends_before;

      if (hit) begin
        joined++;
        if (own_ends != 1) begin
          fail($sformatf("%s: the reset side's flushing output fell %0d times", label, own_ends));
        end
        if (!probe_value) begin
          fail($sformatf("%s: the other side was not flushing when the new request reached it",
                         label));
        end
        if (other_ends > 1) begin
          rejoined++;
        end
      end else begin
        missed++;
      end

      // A write side request cuts the read side each time it finds it running
      if (side == 0 && all_cuts - cuts_before != rd_flush_starts - rd_starts_before) begin
        fail($sformatf(
             "%s: %0d cuts for %0d read side flushes",
             label,
             all_cuts - cuts_before,
             rd_flush_starts - rd_starts_before
             ));
      end
      if (side != 0 && all_cuts != cuts_before) begin
        fail($sformatf("%s: %0d cuts for core resets", label, all_cuts - cuts_before));
      end
    end
    $display("%0d second resets joined a flush, %0d after the other side had run", joined,
             rejoined);
    $display("%0d started a flush of their own, %0d came after the flush had ended", missed, late);
    if (joined < scenarios / 2) begin
      fail($sformatf("only %0d of %0d second resets joined a flush", joined, scenarios));
    end
  endtask

  // A front-end reset whose request reaches the read side while that side still flushes from a
  // core reset, in reset or after it. The front-end reset starts up to one read cycle after the
  // core reset ends, so the read side cannot have finished: it waits for the write side's
  // acknowledge, which the front-end reset withdraws only as it raises the request.
  task automatic run_fe_into_core_flush();
    for (int scenario = 0; scenario < scenarios; scenario++) begin
      real   fe_fall;
      real   fe_rise;
      real   core_fall;
      real   core_rise;
      int    core_length;
      int    fe_length;
      int    offset;
      int    cuts_before;
      int    in_reset_before;
      int    flushing_before;
      int    running_before;
      string label;
      repeat (20 + int'($urandom % 200)) @(posedge rd_clk);
      wait_idle();
      cuts_before = all_cuts;
      in_reset_before = arrivals_in_reset;
      flushing_before = arrivals_flushing;
      running_before = arrivals_running;
      core_length = reset_length();
      fe_length = reset_length();
      offset = int'($urandom % (core_length + 2));
      fork
        core_reset(core_length, core_fall, core_rise);
        begin
          @(posedge rd_clk);
          repeat (offset) @(posedge rd_clk);
          fe_reset(fe_length, fe_fall, fe_rise);
        end
      join
      label = $sformatf("front-end reset at %.0f, %0d read cycles into a core reset at %.0f",
                        fe_fall, offset, core_fall);
      wait_flush_end(later(fe_rise + fe_period, core_rise + clk_period), label, FIGURE_OVERLAP);
      #(10.0 * slow_period);
      if (arrivals_running != running_before ||
          arrivals_in_reset + arrivals_flushing != in_reset_before + flushing_before + 1) begin
        fail($sformatf(
             "%s: the request reached the read side %0d times in reset, %0d flushing, %0d running",
             label,
             arrivals_in_reset - in_reset_before,
             arrivals_flushing - flushing_before,
             arrivals_running - running_before
             ));
      end
      if (all_cuts != cuts_before) begin
        fail($sformatf("%s: %0d cuts", label, all_cuts - cuts_before));
      end
    end
    $display("requests reached the read side %0d times in reset and %0d times flushing after it",
             arrivals_in_reset, arrivals_flushing);
  endtask

  // Front-end resets while the read side reads at full rate: one cut each, in the first cycle
  // of the read side's flush
  task automatic run_fe_cut();
    read_rate = 100;
    for (int scenario = 0; scenario < scenarios; scenario++) begin
      real fall;
      real rise;
      int  cuts_before;
      int  running_before;
      repeat (20 + int'($urandom % 100)) @(posedge rd_clk);
      wait_idle();
      cuts_before = all_cuts;
      running_before = arrivals_running;
      fe_reset(reset_length(), fall, rise);
      wait_flush_end(rise + fe_period, "fe reset while reading", FIGURE_ONE_SIDE);
      #(10.0 * slow_period);
      if (arrivals_running != running_before + 1) begin
        fail($sformatf("fe reset at %.0f: the request found the read side running %0d times",
                       fall, arrivals_running - running_before));
      end
      if (all_cuts != cuts_before + 1) begin
        fail($sformatf("fe reset at %.0f: %0d cuts", fall, all_cuts - cuts_before));
      end
    end
    $display("%0d of %0d cuts came right after a read", cuts_after_read, scenarios);
    if (cuts_after_read < scenarios / 4) begin
      fail("too few cuts came right after a read to show their timing");
    end
  endtask

  // Random contents of every flop of the handshake, the pointers and the crossings
  task automatic deposit_state();
    logic [20:0] bits;
    logic [11:0] more;
    bits = 21'($urandom);
    more = 12'($urandom);
    force u_fifo.u_wr_flush.settle_q = bits[1:0];
    force u_fifo.u_wr_flush.request_q = bits[2];
    force u_fifo.u_wr_flush.acknowledge_q = bits[3];
    force u_fifo.u_wr_flush.flushing_q = bits[4];
    force u_fifo.u_rd_flush.settle_q = bits[6:5];
    force u_fifo.u_rd_flush.request_q = bits[7];
    force u_fifo.u_rd_flush.acknowledge_q = bits[8];
    force u_fifo.u_rd_flush.flushing_q = bits[9];
    force u_fifo.u_wr_request_sync.meta_q = bits[10];
    force u_fifo.u_wr_request_sync.q = bits[11];
    force u_fifo.u_wr_acknowledge_sync.meta_q = bits[12];
    force u_fifo.u_wr_acknowledge_sync.q = bits[13];
    force u_fifo.u_rd_request_sync.meta_q = bits[14];
    force u_fifo.u_rd_request_sync.q = bits[15];
    force u_fifo.u_rd_acknowledge_sync.meta_q = bits[16];
    force u_fifo.u_rd_acknowledge_sync.q = bits[17];
    force u_fifo.wr_ready_q = bits[18];
    force u_fifo.rd_valid_q = bits[19];
    force u_fifo.rd_cut_q = bits[20];
    force u_fifo.u_wr_flush.owed_q = more[0];
    force u_fifo.u_wr_flush.hold_q = more[1];
    force u_fifo.u_wr_flush.settled_q = more[2];
    force u_fifo.u_wr_flush.quiet_q = more[3];
    force u_fifo.u_rd_flush.owed_q = more[4];
    force u_fifo.u_rd_flush.hold_q = more[5];
    force u_fifo.u_rd_flush.settled_q = more[6];
    force u_fifo.u_rd_flush.quiet_q = more[7];
    force u_fifo.u_wr_hold_sync.meta_q = more[8];
    force u_fifo.u_wr_hold_sync.q = more[9];
    force u_fifo.u_rd_hold_sync.meta_q = more[10];
    force u_fifo.u_rd_hold_sync.q = more[11];
    force u_fifo.wr_gray_q = PTR_W'($urandom);
    force u_fifo.rd_gray_q = PTR_W'($urandom);
    force u_fifo.u_wr_gray_sync.meta_q = PTR_W'($urandom);
    force u_fifo.u_wr_gray_sync.q = PTR_W'($urandom);
    force u_fifo.u_rd_gray_sync.meta_q = PTR_W'($urandom);
    force u_fifo.u_rd_gray_sync.q = PTR_W'($urandom);
    #1;
    release u_fifo.u_wr_flush.settle_q;
    release u_fifo.u_wr_flush.request_q;
    release u_fifo.u_wr_flush.acknowledge_q;
    release u_fifo.u_wr_flush.flushing_q;
    release u_fifo.u_rd_flush.settle_q;
    release u_fifo.u_rd_flush.request_q;
    release u_fifo.u_rd_flush.acknowledge_q;
    release u_fifo.u_rd_flush.flushing_q;
    release u_fifo.u_wr_request_sync.meta_q;
    release u_fifo.u_wr_request_sync.q;
    release u_fifo.u_wr_acknowledge_sync.meta_q;
    release u_fifo.u_wr_acknowledge_sync.q;
    release u_fifo.u_rd_request_sync.meta_q;
    release u_fifo.u_rd_request_sync.q;
    release u_fifo.u_rd_acknowledge_sync.meta_q;
    release u_fifo.u_rd_acknowledge_sync.q;
    release u_fifo.wr_ready_q;
    release u_fifo.rd_valid_q;
    release u_fifo.rd_cut_q;
    release u_fifo.u_wr_flush.owed_q;
    release u_fifo.u_wr_flush.hold_q;
    release u_fifo.u_wr_flush.settled_q;
    release u_fifo.u_wr_flush.quiet_q;
    release u_fifo.u_rd_flush.owed_q;
    release u_fifo.u_rd_flush.hold_q;
    release u_fifo.u_rd_flush.settled_q;
    release u_fifo.u_rd_flush.quiet_q;
    release u_fifo.u_wr_hold_sync.meta_q;
    release u_fifo.u_wr_hold_sync.q;
    release u_fifo.u_rd_hold_sync.meta_q;
    release u_fifo.u_rd_hold_sync.q;
    release u_fifo.wr_gray_q;
    release u_fifo.rd_gray_q;
    release u_fifo.u_wr_gray_sync.meta_q;
    release u_fifo.u_wr_gray_sync.q;
    release u_fifo.u_rd_gray_sync.meta_q;
    release u_fifo.u_rd_gray_sync.q;
  endtask

  // Waits for a point just after an edge of one clock and clear of the other clock's next edge.
  // For the shortest hold of a release with a lag, the edge is one of the later side's clock
  // and the earlier side's next edge comes before that clock's next one, so each side samples
  // its reset exactly once.
  task automatic find_deposit_point(input bit shortest, input int release_order);
    bit found;
    found = 1'b0;
    while (!found) begin
      bit  on_wr;
      real own_next;
      real other_next;
      if (shortest && release_order == RELEASE_CORE_FIRST) begin
        on_wr = 1'b1;
      end else if (shortest && release_order == RELEASE_FE_FIRST) begin
        on_wr = 1'b0;
      end else begin
        on_wr = ($urandom % 2) == 0;
      end
      if (on_wr) begin
        @(posedge wr_clk);
        own_next = $realtime + fe_period;
        other_next = rd_edge_last + clk_period;
      end else begin
        @(posedge rd_clk);
        own_next = $realtime + clk_period;
        other_next = wr_edge_last + fe_period;
      end
      found = other_next > $realtime + EDGE_MARGIN;
      if (shortest && release_order != RELEASE_TOGETHER) begin
        found = found && (other_next < own_next - EDGE_MARGIN);
      end
    end
  endtask

  // Stops the writer, lets the reader take every entry, then turns the traffic off
  task automatic quiesce(input string label);
    int saved_write_rate;
    int saved_read_rate;
    int cycles;
    saved_write_rate = write_rate;
    saved_read_rate = read_rate;
    write_rate = 0;
    read_rate = 100;
    cycles = 0;
    while ((wr_valid || expected.size() != 0) && cycles < 200) begin
      @(posedge rd_clk);
      cycles++;
    end
    repeat (4) @(posedge rd_clk);
    if (wr_valid || expected.size() != 0) begin
      fail($sformatf("%s: %0d entries never came out", label, expected.size()));
    end
    traffic_on = 1'b0;
    write_rate = saved_write_rate;
    read_rate = saved_read_rate;
  endtask

  // One power-up: both resets low with random contents of every flop, each reset held for a
  // random 1 to 6 edges of its clock (exactly one in every fourth power-up), then released
  // together or in the given order with the later one 1 to 20 edges behind. Exactly one flush
  // must run on each side, both sides must flush while either reset is low, and the flush must
  // end within the bound after the later reset, with no cut and a FIFO that carries traffic.
  task automatic power_up_from(input int index, input int release_order);
    bit    shortest;
    int    hold;
    int    lag;
    real   fe_release;
    real   core_release;
    real   reset_end;
    real   limit;
    real   figure;
    int    wr_ends_before;
    int    rd_ends_before;
    int    cut_rises_before;
    int    target;
    int    cycles;
    string label;
    shortest = (index % 4) == 0;
    hold = shortest ? 1 : 1 + int'($urandom % 6);
    lag = shortest ? 1 : 1 + int'($urandom % 20);
    label = $sformatf("power-up %0d, hold %0d", index, hold);
    if (release_order != RELEASE_TOGETHER) begin
      label = $sformatf("%s, lag %0d", label, lag);
    end

    // Both resets low with the random state, between edges
    find_deposit_point(shortest, release_order);
    #1;
    $assertoff(0, u_fifo);
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    deposit_state();
    wr_low_edges = 0;
    rd_low_edges = 0;
    wr_ends_before = wr_flush_ends;
    rd_ends_before = rd_flush_ends;
    cut_rises_before = cut_rises;
    power_up_watch = 1'b1;

    // Release, each reset register rising at an edge of its own clock
    fork
      wait_out_checker();
      case (release_order)
        RELEASE_CORE_FIRST: begin
          repeat (hold) @(posedge rd_clk);
          rd_rst_n <= 1'b1;
          core_release = $realtime;
          repeat (lag) @(posedge wr_clk);
          wr_rst_n <= 1'b1;
          fe_release = $realtime;
        end
        RELEASE_FE_FIRST: begin
          repeat (hold) @(posedge wr_clk);
          wr_rst_n <= 1'b1;
          fe_release = $realtime;
          repeat (lag) @(posedge rd_clk);
          rd_rst_n <= 1'b1;
          core_release = $realtime;
        end
        default: begin
          fork
            begin
              repeat (hold) @(posedge wr_clk);
              wr_rst_n <= 1'b1;
              fe_release = $realtime;
            end
            begin
              repeat (hold) @(posedge rd_clk);
              rd_rst_n <= 1'b1;
              core_release = $realtime;
            end
          join
        end
      endcase
    join
    reset_end = (fe_release > core_release) ? fe_release + fe_period : core_release + clk_period;
    #1;
    if (wr_low_edges < 1 || rd_low_edges < 1 || (shortest && (wr_low_edges != 1 ||
                                                              rd_low_edges != 1))) begin
      fail($sformatf("%s: resets sampled low by %0d fe and %0d core edges", label, wr_low_edges,
                     rd_low_edges));
    end
    if (!wr_flushing || !rd_flushing) begin
      fail($sformatf("%s: a flush had ended before the later reset did", label));
    end

    // The flush ends once on each side within the bound, and nothing starts again
    limit = reset_end + (BOUND_SLOW_CYCLES + 2.0) * slow_period;
    while ((wr_flushing || rd_flushing) && ($realtime <= limit)) begin
      @(posedge wr_clk or posedge rd_clk);
    end
    if (wr_flushing || rd_flushing) begin
      fail($sformatf(
           "%s: flush still running %.1f slow cycles after the later reset",
           label,
           ($realtime - reset_end) / slow_period
           ));
    end else begin
      figure = (later(wr_flush_end_time, rd_flush_end_time) - reset_end) / slow_period;
      note_figure(FIGURE_POWER_UP, figure);
      if (figure > BOUND_SLOW_CYCLES) begin
        fail($sformatf("%s: flush ended %.1f slow cycles after the later reset", label, figure));
      end
    end
    #(20.0 * slow_period);
    power_up_watch = 1'b0;
    if (wr_flush_ends != wr_ends_before + 1 || rd_flush_ends != rd_ends_before + 1) begin
      fail($sformatf(
           "%s: %0d write and %0d read flushes ended, one each expected",
           label,
           wr_flush_ends - wr_ends_before,
           rd_flush_ends - rd_ends_before
           ));
    end
    if (cut_rises != cut_rises_before) begin
      fail($sformatf("%s: %0d cuts", label, cut_rises - cut_rises_before));
    end
    if (wr_ready !== 1'b1 || rd_valid !== 1'b0) begin
      fail($sformatf("%s: not empty and ready afterwards", label));
    end

    // Traffic through the scoreboard, enough to wrap the pointers
    expected.delete();
    occupancy = 0;
    target = written + 3 * int'(DEPTH) + int'($urandom % (3 * DEPTH));
    traffic_on = 1'b1;
    cycles = 0;
    while (written < target && cycles < 2000) begin
      @(posedge wr_clk);
      cycles++;
    end
    if (written < target) begin
      fail($sformatf("%s: traffic stalled", label));
    end
    quiesce(label);
  endtask

  task automatic run_power_up_states();
    int release_order;
    int power_ups;
    if (!$value$plusargs("release=%d", release_order)) release_order = RELEASE_TOGETHER;
    if (!$value$plusargs("power_ups=%d", power_ups)) power_ups = 300;
    cut_watch = 1'b0;
    quiesce("before the power-ups");
    for (int index = 0; index < power_ups; index++) begin
      power_up_from(index, release_order);
    end
    $display("%0d power-ups in release order %0d, %0d of them with one edge of each clock",
             power_ups, release_order, (power_ups + 3) / 4);
    expected.delete();
    occupancy = 0;
    @(posedge wr_clk);
    traffic_on = 1'b1;
    beats = written + 2000;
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
        wait_flush_end(later(core_rise + clk_period, fe_rise + fe_period), $sformatf(
                       "core reset %0d read cycles after the fe reset", offset), FIGURE_OVERLAP);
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
    settings_read = 1'b1;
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
    wr_flush_starts = 0;
    rd_flush_starts = 0;
    cut_rises = 0;
    cut_watch = 1'b0;
    power_up_watch = 1'b0;
    probe_armed = 1'b0;
    worst_one_side = -1.0;
    worst_overlap = -1.0;
    worst_power_up = -1.0;
    worst_fe_rise = -1.0;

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
    wait_flush_end($realtime, "power-up", FIGURE_NONE);
    if (wr_ready !== 1'b1 || rd_valid !== 1'b0) begin
      fail("not empty and ready after the power-up flush");
    end
    expected.delete();
    occupancy = 0;
    cuts = 0;
    @(posedge wr_clk);
    traffic_on = 1'b1;
    cut_watch = 1'b1;

    case (test_name)
      "traffic": run_traffic();
      "full":    run_full();
      "rate":    run_rate();
      "resets":  run_resets();
      "power_up_states": run_power_up_states();
      "fe_then_core": run_fe_then_core();
      "join": run_join();
      "fe_into_core_flush": run_fe_into_core_flush();
      "fe_cut": run_fe_cut();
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
    if (worst_one_side >= 0.0) begin
      $display("worst flush end after a reset of one side: %.2f slow cycles after G+1 or H+1",
               worst_one_side);
    end
    if (worst_overlap >= 0.0) begin
      $display("worst flush end after overlapping resets: %.2f slow cycles after the later reset",
               worst_overlap);
    end
    if (worst_power_up >= 0.0) begin
      $display("worst flush end after a power-up: %.2f slow cycles after the later reset",
               worst_power_up);
    end
    if (worst_fe_rise >= 0.0) begin
      $display("worst write side flushing rise: %.2f fe cycles after R+1", worst_fe_rise);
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
