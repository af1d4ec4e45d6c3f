// Discriminator against its own copy of the calibration table and a reference discriminator
module tb;
  import ufd_rdo_pkg::*;
  import disc_ref_pkg::*;

  // Pop to state beat, and request to done when the bank is free, in cycles
  localparam int unsigned LATENCY = 4;
  localparam int unsigned ACCESS_CYCLES = 2;

  localparam int unsigned KINDS = 2;
  localparam int unsigned TABLE_QUBITS = 128;
  localparam int unsigned GROUPS = 32;
  localparam longint PRODUCT_EXTREME = longint'(1) << 26;
  localparam longint OFFSET_MIN = -(longint'(1) << 27);
  localparam longint OFFSET_MAX = (longint'(1) << 27) - 1;

  // Interfaces and unit
  logic clk;
  logic rst_n;
  logic cut;

  ufd_rdo_entry_if entries ();
  ufd_rdo_admit_if admit ();
  ufd_rdo_table_if table_bus ();
  ufd_rdo_state_if state_bus ();
  ufd_rdo_event_if events ();

  ufd_rdo_disc u_disc (
      .clk      (clk),
      .rst_n    (rst_n),
      .entries  (entries.sink),
      .cut      (cut),
      .admit    (admit.requester),
      .table_bus(table_bus.server),
      .states   (state_bus.source),
      .events   (events.disc)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Settings of the test
  string       test_name;
  int unsigned seed;
  int unsigned entries_wanted;
  int unsigned gap_percent;
  int unsigned grant_percent;
  bit          grant_bursts;
  int unsigned table_percent;
  int unsigned write_percent;
  int unsigned cut_percent;
  int unsigned cut_busy_percent;
  int unsigned reset_percent;
  int unsigned stray_percent;
  int unsigned odd_count_percent;
  bit          extremes;
  bit          hot;
  bit          whole_readouts;

  // Checking
  int unsigned cycle;
  int unsigned errors;
  int unsigned watchdog_cycles;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Own copy of the table, writable bits only
  logic [31:0] table_copy [KINDS][TABLE_QUBITS] [WORDS];
  int          last_lookup[KINDS][TABLE_QUBITS];
  int          last_write [KINDS][TABLE_QUBITS];

  // Beats due on the state port
  typedef struct {
    int unsigned        due;
    logic               cut;
    entry_t             entry;
    state_e [LANES-1:0] states;
    logic [LANES-1:0]   feedback_en;
  } beat_t;

  beat_t expected[$];

  // Source: entries planned and the one at the head
  entry_t plan[$];
  int unsigned quiet_cycles;

  // Table access in progress
  typedef struct {
    logic        write;
    kind_e       kind;
    qubit_t      qubit;
    logic [1:0]  word;
    logic [31:0] wdata;
    logic [31:0] wmask;
  } access_t;

  access_t            fill                 [     $];
  bit                 access_pending;
  access_t            access;
  int unsigned        access_start;
  int unsigned        access_waited;
  bit                 access_performed;
  int unsigned        access_perform;
  logic        [31:0] access_expect;
  bit                 table_traffic;

  // Grant and reset plans
  int unsigned        grant_run;
  int unsigned        reset_run;

  // Coverage
  int unsigned        beats_checked;
  int unsigned        entries_popped;
  int unsigned        cuts_sent;
  int unsigned        cuts_busy;
  int unsigned        stall_cycles;
  int unsigned        takes;
  int unsigned        reads_checked;
  int unsigned        writes_done;
  int unsigned        reads_streaming;
  int unsigned        writes_streaming;
  int unsigned        reads_requested;
  int unsigned        reads_dropped;
  int unsigned        beats_owed;
  int unsigned        beats_dropped;
  int unsigned        forced_slots;
  int unsigned        lookups_after_write;
  int unsigned        lookups_before_write;
  int unsigned        boundary_hits;
  int unsigned        extreme_products;
  int unsigned        extreme_offsets;
  int unsigned        resets;
  int unsigned        longest_run;
  int unsigned        pop_run;
  int unsigned        state_counts         [STATES];

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int unsigned pick(input int unsigned choices);
    return $urandom_range(choices - 1);
  endfunction

  function automatic cal_words_t copy_of(input kind_e kind, input qubit_t qubit);
    cal_words_t words;
    for (int unsigned word = 0; word < WORDS; word++) words[word] = table_copy[kind][qubit][word];
    return words;
  endfunction

  // Calibration data
  function automatic logic [11:0] pick_coef();
    int unsigned choice;
    choice = pick(8);
    case (choice)
      0: return 12'h800;
      1: return 12'h7FF;
      2: return 12'hFFF;
      3: return 12'h001;
      4: return 12'h000;
      default: return 12'($urandom);
    endcase
  endfunction

  function automatic logic [27:0] pick_offset();
    int unsigned choice;
    choice = pick(7);
    case (choice)
      0: return 28'h800_0000;
      1: return 28'h7FF_FFFF;
      2: return 28'hFFF_FFFF;
      3: return 28'h000_0000;
      4: return 28'($signed($urandom_range(40000)) - 20000);
      default: return 28'($urandom);
    endcase
  endfunction

  // Some rows get a unit coefficient and a small offset, so that the generator can place a
  // result exactly on a decision boundary
  function automatic logic [31:0] pick_word(input int unsigned word);
    logic [31:0] value;
    value = $urandom;
    if (!extremes) return value;
    case (word)
      0, 2: begin
        if (chance(30)) begin
          value[11:0]  = chance(50) ? 12'h001 : 12'hFFF;
          value[27:16] = 12'($signed($urandom_range(16)) - 8);
        end else begin
          value[11:0]  = pick_coef();
          value[27:16] = pick_coef();
        end
      end
      default: begin
        value[27:0] = chance(30) ? 28'($signed($urandom_range(40000)) - 20000) : pick_offset();
      end
    endcase
    return value;
  endfunction

  function automatic logic [15:0] pick_sample();
    int unsigned choice;
    if (extremes) begin
      choice = pick(8);
      case (choice)
        0: return 16'h8000;
        1: return 16'h7FFF;
        2: return 16'h0000;
        3: return 16'hFFFF;
        default: return 16'($urandom);
      endcase
    end
    return 16'($urandom);
  endfunction

  // A result on or next to the boundary of one discriminant, when the current row allows it
  function automatic result_t pick_result(input kind_e kind, input qubit_t qubit);
    result_t    result;
    cal_words_t words;
    longint     a;
    longint     b;
    longint     c;
    longint     rest;
    int         coef_word;
    result.i = pick_sample();
    result.q = pick_sample();
    if (extremes && chance(40)) begin
      words     = copy_of(kind, qubit);
      coef_word = chance(50) ? 2 : 0;
      a         = field(words[coef_word], 0, 12);
      b         = field(words[coef_word], 16, 12);
      c         = field(words[coef_word+1], 0, 28);
      if (a == 1 || a == -1) begin
        rest = longint'($urandom_range(1)) - 1 - b * longint'(result.q) - c;
        rest = rest * a;
        if (rest >= -32768 && rest <= 32767) result.i = 16'(rest);
      end
    end
    return result;
  endfunction

  // Readouts for the source
  function automatic void plan_readout();
    entry_t      entry;
    kind_e       kind;
    int unsigned first_group;
    int unsigned length;
    logic        first_mark;
    bit          closing;

    if (!hot && chance(stray_percent)) begin
      entry       = '0;
      entry.stray = 1'b1;
      plan.push_back(entry);
      return;
    end

    kind = kind_e'($urandom_range(1));
    if (hot) begin
      kind        = KIND_MEASURE;
      first_group = 0;
      length      = 2;
    end else if (whole_readouts) begin
      first_group = 0;
      length      = kind == KIND_DATA ? DATA_GROUPS : MEASURE_GROUPS;
    end else begin
      first_group = $urandom_range(GROUPS - 1);
      length      = $urandom_range((GROUPS - first_group < 8) ? GROUPS - first_group : 8, 1);
    end
    first_mark = 1'($urandom_range(1));
    closing    = !hot && chance(10);

    for (int unsigned index = 0; index < length; index++) begin
      entry        = '0;
      entry.kind   = kind;
      entry.group  = GROUP_W'(first_group + index);
      entry.first  = first_mark;
      entry.start  = index == 0;
      entry.finish = index == length - 1 && !closing;
      entry.count  = 3'd4;
      if (index == length - 1 && whole_readouts) begin
        entry.count = kind == KIND_DATA ? 3'd1 : 3'd4;
      end else if (index == length - 1 && !hot) begin
        entry.count = 3'($urandom_range(4, 1));
      end
      if (chance(odd_count_percent)) entry.count = 3'($urandom_range(4));
      entry.damaged = entry.finish && chance(10);
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        entry.results[lane] = pick_result(kind, QUBIT_W'(4 * (first_group + index) + lane));
      end
      plan.push_back(entry);
    end

    // A readout closed by an entry without results
    if (closing) begin
      entry         = '0;
      entry.kind    = kind;
      entry.group   = GROUP_W'(first_group + length);
      entry.first   = first_mark;
      entry.finish  = 1'b1;
      entry.damaged = 1'b1;
      for (int unsigned lane = 0; lane < LANES; lane++) entry.results[lane] = result_t'($urandom);
      plan.push_back(entry);
    end
  endfunction

  // Beat the unit owes for a popped entry
  function automatic beat_t expect_entry(input entry_t entry);
    beat_t      beat;
    verdict_t   verdict;
    cal_words_t words;
    qubit_t     qubit;
    longint     i_value;
    longint     q_value;
    longint     offset;

    beat.due         = cycle + LATENCY;
    beat.cut         = 1'b0;
    beat.entry       = entry;
    beat.feedback_en = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      beat.states[lane] = STATE_0;
      if (lane < 32'(entry.count)) begin
        qubit   = QUBIT_W'(4 * 32'(entry.group) + lane);
        words   = copy_of(entry.kind, qubit);
        i_value = longint'(entry.results[lane].i);
        q_value = longint'(entry.results[lane].q);
        verdict = discriminate(words, i_value, q_value);
        if (!fits_disc(verdict.f0) || !fits_disc(verdict.f1)) begin
          fail($sformatf("discriminant outside 29 bits: %0d %0d", verdict.f0, verdict.f1));
        end
        beat.states[lane]      = state_e'(verdict.state);
        beat.feedback_en[lane] = verdict.feedback;

        // Coverage of the corners
        if (verdict.f0 == 0 || verdict.f0 == -1 || verdict.f1 == 0 || verdict.f1 == -1) begin
          boundary_hits++;
        end
        for (int unsigned word = 0; word < WORDS; word += 2) begin
          if (field(words[word], 0, 12) * i_value == PRODUCT_EXTREME) extreme_products++;
          offset = field(words[word+1], 0, 28);
          if (offset == OFFSET_MIN || offset == OFFSET_MAX) extreme_offsets++;
        end
        if (last_write[entry.kind][qubit] == int'(cycle) - 1) lookups_after_write++;
        last_lookup[entry.kind][qubit] = int'(cycle);
      end
    end
    return beat;
  endfunction

  function automatic beat_t expect_cut();
    beat_t beat;
    beat.due         = cycle + LATENCY;
    beat.cut         = 1'b1;
    beat.entry       = '0;
    beat.feedback_en = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) beat.states[lane] = STATE_0;
    return beat;
  endfunction

  function automatic void compare_beat(input beat_t beat);
    string       where;
    logic  [4:0] flags;
    logic  [4:0] flags_expected;

    where = $sformatf(
        "beat of kind %0d group %0d count %0d cut %0d due %0d",
        beat.entry.kind,
        beat.entry.group,
        beat.entry.count,
        beat.cut,
        beat.due
    );
    flags = {
      state_bus.first, state_bus.start, state_bus.finish, state_bus.damaged, state_bus.stray
    };
    flags_expected = {
      beat.entry.first, beat.entry.start, beat.entry.finish, beat.entry.damaged, beat.entry.stray
    };

    if (beat.due != cycle) fail($sformatf("%s arrived at %0d", where, cycle));
    if (state_bus.cut !== beat.cut) fail($sformatf("%s: cut %b", where, state_bus.cut));
    if (state_bus.kind !== beat.entry.kind || state_bus.group !== beat.entry.group ||
        state_bus.count !== beat.entry.count || flags !== flags_expected) begin
      fail($sformatf(
           "%s: kind %0d group %0d count %0d flags %b",
           where,
           state_bus.kind,
           state_bus.group,
           state_bus.count,
           flags
           ));
    end
    if (state_bus.results !== beat.entry.results) fail($sformatf("%s: results differ", where));
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (state_bus.states[lane] !== beat.states[lane] ||
          state_bus.feedback_en[lane] !== beat.feedback_en[lane]) begin
        fail($sformatf(
             "%s, lane %0d: state %0d feedback %b, expected %0d %b",
             where,
             lane,
             state_bus.states[lane],
             state_bus.feedback_en[lane],
             beat.states[lane],
             beat.feedback_en[lane]
             ));
      end
    end
  endfunction

  // Per-state result counts of the beat on the port
  function automatic void check_results_event(input bit present, input beat_t beat);
    logic [COUNT_W-1:0] count[STATES];
    for (int unsigned state = 0; state < STATES; state++) count[state] = '0;
    if (present && !beat.cut) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (lane < 32'(beat.entry.count)) begin
          count[beat.states[lane]]++;
          state_counts[beat.states[lane]]++;
        end
      end
    end
    for (int unsigned state = 0; state < STATES; state++) begin
      if (events.results[state] !== count[state]) begin
        fail($sformatf(
             "results event for state %0d: %0d, expected %0d",
             state,
             events.results[state],
             count[state]
             ));
      end
    end
  endfunction

  // Table accesses
  function automatic access_t random_access();
    access_t next;
    logic [3:0] strobes;
    next.write = chance(write_percent);
    if (hot) begin
      next.kind  = KIND_MEASURE;
      next.qubit = 7'($urandom_range(7));
    end else begin
      next.kind  = kind_e'($urandom_range(1));
      next.qubit = 7'($urandom_range(TABLE_QUBITS - 1));
    end
    next.word  = 2'($urandom_range(3));
    next.wdata = pick_word(32'(next.word));
    strobes    = chance(50) ? 4'hF : 4'($urandom);
    next.wmask = {{8{strobes[3]}}, {8{strobes[2]}}, {8{strobes[1]}}, {8{strobes[0]}}};
    return next;
  endfunction

  // Fields are left random while no access is requested
  task automatic drive_access(input bit request, input access_t next);
    table_bus.request = request;
    if (request) begin
      table_bus.write = next.write;
      table_bus.kind  = next.kind;
      table_bus.qubit = next.qubit;
      table_bus.word  = next.word;
      table_bus.wdata = next.wdata;
      table_bus.wmask = next.wmask;
    end else begin
      table_bus.write = 1'($urandom);
      table_bus.kind  = kind_e'($urandom_range(1));
      table_bus.qubit = 7'($urandom);
      table_bus.word  = 2'($urandom);
      table_bus.wdata = $urandom;
      table_bus.wmask = $urandom;
    end
  endtask

  // Checks and model for the cycle that ends at this edge
  task automatic check_cycle();
    bit                 pop;
    bit                 forced;
    bit                 bank_busy;
    bit                 present;
    beat_t              beat;
    int unsigned        lane;
    logic        [31:0] mask;

    pop    = rst_n && entries.valid && entries.ready;
    forced = access_pending && !access_performed && access_waited == TABLE_WAIT_LIMIT;

    // Pop and admission
    if (!rst_n) begin
      if (entries.ready !== 1'b0 || admit.request !== 1'b0 || admit.take !== 1'b0) begin
        fail("ready, request or take high in reset");
      end
    end else begin
      if (admit.request !== (entries.valid && entries.entry.start)) begin
        fail($sformatf("admission request %b", admit.request));
      end
      if (admit.request && (admit.kind !== entries.entry.kind ||
                            admit.first !== entries.entry.first)) begin
        fail("admission request fields differ from the head");
      end
      if (admit.take !== (pop && entries.entry.start)) fail($sformatf("take %b", admit.take));
      if (pop && entries.entry.start && !admit.grant) fail("start entry popped without grant");
      if (events.stall !== (entries.valid && entries.entry.start && !admit.grant)) begin
        fail($sformatf("stall event %b", events.stall));
      end
      if (events.readout !== admit.take) fail("readout event differs from take");
      if (entries.valid && (!entries.entry.start || admit.grant) && !cut && !forced &&
          !entries.ready) begin
        fail("entry held at the head without cause");
      end
      if (pop && cut) fail("entry popped in the cycle of a cut");
      if (events.stall) stall_cycles++;
      if (admit.take) takes++;
    end

    // Lookups against the copy as it is now
    if (pop) begin
      expected.push_back(expect_entry(entries.entry));
      beats_owed++;
      entries_popped++;
      pop_run++;
      if (pop_run > longest_run) longest_run = pop_run;
    end else begin
      pop_run = 0;
    end
    if (rst_n && cut && !pop) begin
      expected.push_back(expect_cut());
      beats_owed++;
    end

    // Table access slot: the first cycle whose pop does not look up the access's bank
    if (rst_n && access_pending) begin
      if (!access_performed) begin
        lane = 32'(access.qubit[1:0]);
        bank_busy = pop && lane < 32'(entries.entry.count);
        if (!bank_busy) begin
          access_performed = 1'b1;
          access_perform   = cycle;
          mask             = access.wmask & WRITABLE[access.word];
          if (forced) forced_slots++;
          if (access.write) begin
            table_copy[access.kind][access.qubit][access.word] =
                (table_copy[access.kind][access.qubit][access.word] & ~mask) |
                (access.wdata & mask);
            last_write[access.kind][access.qubit] = int'(cycle);
            if (last_lookup[access.kind][access.qubit] == int'(cycle) - 1) begin
              lookups_before_write++;
            end
            writes_done++;
          end else begin
            access_expect = table_copy[access.kind][access.qubit][access.word] &
                WRITABLE[access.word];
          end
        end else if (forced) begin
          fail($sformatf(
               "table access to bank %0d still blocked after %0d cycles", lane, access_waited));
        end
        access_waited++;
      end
      if (table_bus.done) begin
        if (!access_performed || cycle != access_perform + ACCESS_CYCLES) begin
          fail($sformatf(
               "table done at %0d, access slot %0d (performed %b, requested %0d)",
               cycle,
               access_perform,
               access_performed,
               access_start
               ));
        end
        if (!access.write) begin
          if (table_bus.rdata !== access_expect) begin
            fail($sformatf(
                 "table read kind %0d qubit %0d word %0d: %h, expected %h",
                 access.kind,
                 access.qubit,
                 access.word,
                 table_bus.rdata,
                 access_expect
                 ));
          end
          reads_checked++;
        end
        access_pending = 1'b0;
      end else if (cycle - access_start > TABLE_WAIT_LIMIT + ACCESS_CYCLES) begin
        fail($sformatf("table access requested at %0d not done", access_start));
        access_pending = 1'b0;
      end
    end else if (rst_n && table_bus.done) begin
      fail("table done without a request");
    end

    // State port, whose flops hold their start-up value until the first reset edge
    if (cycle < 2) return;
    present = state_bus.valid === 1'b1;
    beat    = expect_cut();
    if (present) begin
      if (expected.size() == 0) begin
        fail("state beat without a pop");
      end else begin
        beat = expected.pop_front();
        compare_beat(beat);
        beats_checked++;
      end
    end else if (state_bus.valid !== 1'b0) begin
      fail("state valid unknown");
    end else if (expected.size() != 0 && expected[0].due <= cycle) begin
      fail($sformatf("state beat due at %0d missing", expected[0].due));
      void'(expected.pop_front());
    end
    check_results_event(present, beat);

    // A reset drops everything in flight
    if (!rst_n) begin
      while (expected.size() != 0 && expected[$].due > cycle) begin
        void'(expected.pop_back());
        beats_dropped++;
      end
      if (access_pending && !access.write) reads_dropped++;
      access_pending = 1'b0;
    end
  endtask

  // Inputs for the next cycle, applied after the falling edge
  bit next_rst_n;
  logic next_valid;
  entry_t next_entry;
  logic next_cut;
  logic next_grant;

  task automatic plan_cycle(input bit streaming);
    bit popped;
    popped = rst_n && entries.valid && entries.ready;

    // Reset
    next_rst_n = 1'b1;
    if (reset_run > 0) begin
      reset_run--;
      next_rst_n = reset_run == 0;
    end else if (streaming && chance(reset_percent) && $urandom_range(499) == 0) begin
      reset_run = $urandom_range(3, 1);
      resets++;
      next_rst_n = 1'b0;
    end

    // Source, which holds its head until popped. A core reset flushes the FIFO, so the head is
    // dropped, and after a cut the FIFO stays empty for a few cycles.
    next_valid = 1'b0;
    next_entry = entry_t'(ENTRY_W'({$urandom, $urandom, $urandom, $urandom, $urandom}));
    if (!next_rst_n) begin
      next_valid = 1'b0;
    end else if (entries.valid && !popped && rst_n) begin
      next_valid = 1'b1;
      next_entry = entries.entry;
    end else if (quiet_cycles > 0) begin
      quiet_cycles--;
    end else if (streaming && !chance(gap_percent)) begin
      if (plan.size() == 0) plan_readout();
      next_valid = 1'b1;
      next_entry = plan.pop_front();
    end

    // Cut, normally while the FIFO delivers nothing
    next_cut = 1'b0;
    if (streaming && next_rst_n && chance(cut_percent)) begin
      if (!next_valid) begin
        next_cut = 1'b1;
        cuts_sent++;
        quiet_cycles = $urandom_range(4);
      end else if (chance(cut_busy_percent)) begin
        next_cut = 1'b1;
        cuts_sent++;
        cuts_busy++;
      end
    end

    // Grant, either per cycle or in runs
    if (grant_bursts) begin
      if (grant_run == 0) begin
        next_grant = !admit.grant;
        grant_run  = next_grant ? $urandom_range(6, 1) : $urandom_range(40, 1);
      end else begin
        next_grant = admit.grant;
        grant_run--;
      end
    end else begin
      next_grant = chance(grant_percent);
    end
  endtask

  bit next_request;

  function automatic void plan_table(input bit next_reset);
    if (next_reset) begin
      if (access_pending && !access.write) reads_dropped++;
      access_pending = 1'b0;
    end else if (!access_pending) begin
      if (fill.size() != 0) begin
        access = fill.pop_front();
        access_pending = 1'b1;
      end else if (table_traffic && chance(table_percent)) begin
        access = random_access();
        access_pending = 1'b1;
        if (access.write) writes_streaming++;
        else reads_streaming++;
      end
      if (access_pending) begin
        if (!access.write) reads_requested++;
        access_start     = cycle + 1;
        access_waited    = 0;
        access_performed = 1'b0;
      end
    end
    next_request = access_pending;
  endfunction

  function automatic void queue_whole_table(input bit write);
    access_t next;
    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      for (int unsigned qubit = 0; qubit < TABLE_QUBITS; qubit++) begin
        for (int unsigned word = 0; word < WORDS; word++) begin
          next.write = write;
          next.kind  = kind_e'(kind);
          next.qubit = 7'(qubit);
          next.word  = 2'(word);
          next.wdata = pick_word(word);
          next.wmask = '1;
          fill.push_back(next);
        end
      end
    end
  endfunction

  // One clock cycle of the bench
  task automatic step(input bit streaming);
    @(posedge clk);
    cycle++;
    check_cycle();
    plan_cycle(streaming);
    plan_table(!next_rst_n);
    @(negedge clk);
    rst_n         = next_rst_n;
    entries.valid = next_valid;
    entries.entry = next_entry;
    cut           = next_cut;
    admit.grant   = next_grant;
    drive_access(next_request, access);
    if (cycle > watchdog_cycles) begin
      $display("watchdog: no end after %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1);
    end
  endtask

  task automatic settings();
    entries_wanted    = 50000;
    gap_percent       = 30;
    grant_percent     = 70;
    grant_bursts      = 1'b0;
    table_percent     = 5;
    write_percent     = 60;
    cut_percent       = 0;
    cut_busy_percent  = 0;
    reset_percent     = 0;
    stray_percent     = 8;
    odd_count_percent = 12;
    extremes          = 1'b0;
    hot               = 1'b0;
    whole_readouts    = 1'b0;
    case (test_name)
      "random": begin
        cut_percent = 1;
      end
      "extremes": begin
        extremes = 1'b1;
      end
      "full_rate": begin
        gap_percent       = 0;
        grant_percent     = 100;
        table_percent     = 40;
        stray_percent     = 0;
        odd_count_percent = 0;
        whole_readouts    = 1'b1;
      end
      "admission": begin
        gap_percent   = 10;
        grant_bursts  = 1'b1;
        table_percent = 10;
      end
      "cut": begin
        cut_percent      = 6;
        cut_busy_percent = 20;
      end
      "visibility": begin
        gap_percent       = 0;
        grant_percent     = 100;
        table_percent     = 60;
        write_percent     = 90;
        stray_percent     = 0;
        odd_count_percent = 0;
        hot               = 1'b1;
      end
      "reset": begin
        reset_percent = 100;
        cut_percent   = 1;
      end
      default: begin
        $display("unknown test %s", test_name);
        $display("TEST FAILED");
        $fatal(1);
      end
    endcase
    void'($value$plusargs("entries=%d", entries_wanted));
  endtask

  // Coverage the test must reach, so that no check passes for want of stimulus
  function automatic void require(input bit condition, input string what);
    if (!condition) fail($sformatf("coverage not reached: %s", what));
  endfunction

  task automatic final_checks();
    require(entries_popped >= entries_wanted, "entries popped");
    require(beats_checked + beats_dropped == beats_owed, "every beat checked or lost to a reset");
    require(beats_dropped == 0 || resets > 0, "no beat lost without a reset");
    require(expected.size() == 0, "no beat left owing");
    for (int unsigned state = 0; state < STATES; state++) begin
      require(state_counts[state] > 0, $sformatf("state %0d discriminated", state));
    end
    require(reads_streaming >= 20 && writes_streaming >= 20, "table traffic with the stream");
    require(reads_checked + reads_dropped == reads_requested, "every table read answered");
    case (test_name)
      "random": require(cuts_sent >= 10 && stall_cycles >= 100, "cuts and stalls");
      "extremes": begin
        require(boundary_hits >= 100, "results on a decision boundary");
        require(extreme_products >= 5, "extreme products");
        require(extreme_offsets >= 100, "extreme offsets");
      end
      "full_rate": begin
        require(forced_slots >= 50, "forced table slots");
        require(longest_run >= 40, "back-to-back pops");
      end
      "admission": require(stall_cycles >= 2000 && takes >= 500, "admission stalls");
      "cut": require(cuts_sent >= 200 && cuts_busy >= 10, "cut markers");
      "visibility": begin
        require(lookups_after_write >= 50, "lookups right after a write");
        require(lookups_before_write >= 50, "lookups right before a write");
        require(forced_slots >= 50, "forced table slots");
      end
      "reset": require(resets >= 5, "resets");
      default: ;
    endcase
  endtask

  // Bench state is cleared here, since every variable starts random
  function automatic void clear_counts();
    errors               = 0;
    cycle                = 0;
    quiet_cycles         = 0;
    grant_run            = 0;
    beats_checked        = 0;
    entries_popped       = 0;
    cuts_sent            = 0;
    cuts_busy            = 0;
    stall_cycles         = 0;
    takes                = 0;
    reads_checked        = 0;
    writes_done          = 0;
    reads_streaming      = 0;
    writes_streaming     = 0;
    reads_requested      = 0;
    reads_dropped        = 0;
    beats_owed           = 0;
    beats_dropped        = 0;
    forced_slots         = 0;
    lookups_after_write  = 0;
    lookups_before_write = 0;
    boundary_hits        = 0;
    extreme_products     = 0;
    extreme_offsets      = 0;
    resets               = 0;
    longest_run          = 0;
    pop_run              = 0;
    for (int unsigned state = 0; state < STATES; state++) state_counts[state] = 0;
  endfunction

  initial begin
    clear_counts();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    settings();
    watchdog_cycles = 40 * entries_wanted + 200_000;

    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      for (int unsigned qubit = 0; qubit < TABLE_QUBITS; qubit++) begin
        last_lookup[kind][qubit] = -10;
        last_write[kind][qubit]  = -10;
      end
    end

    // Reset, with the inputs idle
    rst_n             = 1'b0;
    cut               = 1'b0;
    entries.valid     = 1'b0;
    admit.grant       = 1'b0;
    table_bus.request = 1'b0;
    access_pending    = 1'b0;
    table_traffic     = 1'b0;
    reset_run         = $urandom_range(4, 2);
    repeat (reset_run + 1) step(1'b0);

    // Whole table written through the access port, then traffic with the stream
    queue_whole_table(1'b1);
    while (fill.size() != 0 || access_pending) step(1'b0);
    table_traffic = 1'b1;
    while (entries_popped < entries_wanted) step(1'b1);
    while (entries.valid) step(1'b0);
    table_traffic = 1'b0;
    repeat (LATENCY + 2) step(1'b0);
    while (access_pending) step(1'b0);

    // Every word read back
    queue_whole_table(1'b0);
    while (fill.size() != 0 || access_pending) step(1'b0);
    repeat (4) step(1'b0);

    final_checks();
    $display("%0d beats, %0d entries, %0d reads, %0d writes, %0d forced slots, %0d stalls,",
             beats_checked, entries_popped, reads_checked, writes_done, forced_slots, stall_cycles);
    $display("%0d cuts, %0d resets, %0d boundary results, %0d/%0d lookups next to a write",
             cuts_sent, resets, boundary_hits, lookups_before_write, lookups_after_write);
    $display("states %0d %0d %0d, longest pop run %0d, %0d cycles", state_counts[0],
             state_counts[1], state_counts[2], longest_run, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
