// Scoreboard of the readout block: receiver view, model feeding and output comparison
package rdo_tb_scoreboard_pkg;
  import ufd_rdo_pkg::*;
  import rdo_tb_pkg::*;

  localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;

  typedef struct {
    bit present;
    int codewords;
    int mask;
  } feedback_guess_t;

  class rdo_scoreboard;
    virtual rdo_tb_if         vif;

    // Receiver view
    rdo_readout               current;
    bit                       in_readout;
    bit                       stray_armed;
    int                       lose_beats;
    bit                       discard;
    bit                       discard_saw_low;
    bit                       core_released;
    int                       next_id;
    int                       promised_rounds;
    bit                       rounds_unknown;
    rdo_readout               readouts              [$];

    // Model inputs not yet fed
    rdo_event                 events                [$];

    // Register values as stored, and the model's view of CTRL and CODEWORDS
    bit               [ 31:0] ctrl;
    bit               [ 31:0] next_exp;
    bit               [ 31:0] codewords;
    bit               [ 31:0] cal_addr;
    bit               [ 31:0] irq_enable;
    bit               [ 31:0] shot_ctrl;
    bit               [ 31:0] shot_addr;
    bit               [ 31:0] model_ctrl;
    bit               [ 31:0] model_codewords;
    bit               [ 31:0] cal_table             [2] [128][4];

    // Outputs of the block and expectations of the model
    feedback_beat_t           dut_feedback          [$];
    round_t                   dut_rounds            [$];
    logical_result_t          dut_logical           [$];
    feedback_beat_t           exp_feedback          [$];
    round_t                   exp_rounds            [$];
    logical_result_t          exp_logical           [$];
    longint                   round_seen_time       [$];

    // Round being collected
    bit               [127:0] round_beats;
    int                       round_beat;
    int                       round_user;
    longint                   round_tready_low;

    // Core reset tracking
    bit                       rst_before;
    bit                       rst_before2;
    bit                       sync_due;
    bit                       powered;

    // Checks and measurements
    bit                       check_latency;
    bit                       feed_cut_at_reset;
    bit                       trace;
    bit                       fe_reset_before;
    int                       cut_damaged;
    longint                   flushes_fed;
    longint                   feedback_checked;
    longint                   rounds_checked;
    longint                   logical_checked;
    longint                   readouts_fed;
    longint                   damaged_fed;
    longint                   strays_fed;
    longint                   decoder_beats_fed;
    longint                   expectations_dropped;
    longint                   dropped_readouts;
    longint                   cut_readouts;
    int                       worst_feedback_cycles;
    int                       worst_round_cycles;
    int                       worst_logical_cycles;
    longint                   free_writes_early;
    longint                   first_marks_sent;

    function new(virtual rdo_tb_if vif);
      this.vif = vif;
      trace = $test$plusargs("trace");
      fe_reset_before = 0;
      cut_damaged = 0;
      flushes_fed = 0;
      next_id = 0;
      in_readout = 0;
      stray_armed = 0;
      lose_beats = 0;
      discard = 0;
      discard_saw_low = 0;
      core_released = 0;
      promised_rounds = 0;
      rounds_unknown = 0;
      round_beat = 0;
      round_user = 0;
      round_tready_low = 0;
      rst_before = 1;
      rst_before2 = 1;
      sync_due = 0;
      powered = 0;
      check_latency = 0;
      feed_cut_at_reset = 0;
      feedback_checked = 0;
      rounds_checked = 0;
      logical_checked = 0;
      readouts_fed = 0;
      damaged_fed = 0;
      strays_fed = 0;
      decoder_beats_fed = 0;
      expectations_dropped = 0;
      dropped_readouts = 0;
      cut_readouts = 0;
      worst_feedback_cycles = 0;
      worst_round_cycles = 0;
      worst_logical_cycles = 0;
      free_writes_early = 0;
      first_marks_sent = 0;
      reset_registers();
    endfunction

    function void reset_registers();
      ctrl = CTRL_RESET;
      next_exp = 0;
      codewords = 0;
      cal_addr = 0;
      irq_enable = 0;
      shot_ctrl = 0;
      shot_addr = 0;
      model_ctrl = CTRL_RESET;
      model_codewords = 0;
    endfunction

    function longint now();
      return longint'($time);
    endfunction

    // Register writes, mirrored when the access completes

    function bit [31:0] merge(bit [31:0] old_value, bit [31:0] data, bit [3:0] strobe);
      bit [31:0] value;
      value = old_value;
      for (int lane = 0; lane < 4; lane++) begin
        if (strobe[lane]) value[8*lane+:8] = data[8*lane+:8];
      end
      return value;
    endfunction

    function void push_event(rdo_event event_item);
      events.push_back(event_item);
    endfunction

    // A register write that the model takes in order with the traffic
    function void push_write(event_kind_e kind, int unsigned value);
      rdo_event event_item;
      event_item = new(kind, now());
      event_item.value = value;
      push_event(event_item);
    endfunction

    function void on_write(bit [7:0] address, bit [31:0] data, bit [3:0] strobe);
      rdo_event event_item;
      bit [7:0] offset;
      if (trace) $display("[%0t] write %h = %h strobes %h", $time, address, data, strobe);
      offset = {address[7:2], 2'b00};
      case (offset)
        REG_CTRL: begin
          ctrl = merge(ctrl, data, strobe) & CTRL_MASK;
          push_write(EV_CTRL, ctrl);
        end
        REG_NEXT_EXP: begin
          next_exp = merge(next_exp, data, strobe) & 32'h3;
          push_write(EV_NEXT_EXP, next_exp);
        end
        REG_CODEWORDS: begin
          codewords = merge(codewords, data, strobe) & 32'hFF_FFFF;
          push_write(EV_CODEWORDS, codewords);
        end
        REG_FLAGS: push_write(EV_CLEAR_FLAGS, merge(0, data, strobe) & 32'(FLAG_MASK));
        REG_IRQ_ENABLE: irq_enable = merge(irq_enable, data, strobe) & 32'(FLAG_MASK);
        REG_CAL_ADDR: cal_addr = merge(cal_addr, data, strobe) & 32'h3FF;
        REG_CAL_DATA: begin
          int kind;
          int qubit;
          int word;
          word = int'(cal_addr[1:0]);
          qubit = int'(cal_addr[8:2]);
          kind = int'(cal_addr[9]);
          cal_table[kind][qubit][word] = merge(cal_table[kind][qubit][word], data, strobe) &
              CAL_WORD_MASK[word];
          event_item = new(EV_CAL, now());
          event_item.kind_field = kind;
          event_item.qubit = qubit;
          event_item.word = word;
          event_item.value = cal_table[kind][qubit][word];
          push_event(event_item);
        end
        REG_SHOT_CTRL: shot_ctrl = merge(shot_ctrl, data, strobe) & 32'h1FF;
        REG_SHOT_ADDR: shot_addr = merge(shot_addr, data, strobe) & 32'hFF;
        default: begin
          if (offset >= REG_READOUTS && offset <= REG_LOGICAL_RESULTS) begin
            event_item = new(EV_CLEAR_COUNTER, now());
            event_item.word = int'(offset);
            push_event(event_item);
          end
        end
      endcase
    endfunction

    // The test saw the block take a NEXT_EXP write for the experiment whose opening readout
    // had already started; the model takes it before that readout too
    function void mark_next_exp_early(bit [31:0] value);
      for (int index = events.size() - 1; index >= 0; index--) begin
        if (events[index].kind == EV_NEXT_EXP && !events[index].applied &&
            events[index].value == value) begin
          events[index].taken_early = 1;
          return;
        end
      end
      rdo_log::fail($sformatf("no NEXT_EXP write of %h waits to be fed", value));
    endfunction

    // Receiver view of the results stream

    function void begin_readout(int kind, bit first, longint time_ps);
      rdo_event event_item;
      current = new(next_id, kind, first, time_ps);
      next_id++;
      in_readout = 1;
      if (first) first_marks_sent++;
      readouts.push_back(current);
      event_item = new(EV_READOUT, time_ps);
      event_item.readout = current;
      push_event(event_item);
      if (rounds_unknown) current.round_index = -1;
      else begin
        current.round_index = promised_rounds;
        promised_rounds++;
      end
    endfunction

    function void end_readout(bit damaged);
      current.ended = 1;
      current.damaged = damaged;
      in_readout = 0;
      stray_armed = !damaged;
    endfunction

    function void rx_beat(bit [63:0] data, bit last, bit [2:0] user, longint time_ps);
      int expected_beats;
      int qubit;
      if (user[RX_USER_START]) begin
        if (in_readout) end_readout(1);
        begin_readout(int'(user[RX_USER_KIND]), user[RX_USER_FIRST], time_ps);
      end else if (!in_readout) begin
        if (stray_armed) begin
          rdo_event event_item;
          event_item = new(EV_STRAY, time_ps);
          push_event(event_item);
        end
        stray_armed = 0;
        return;
      end
      qubit = 2 * current.beats;
      for (int half = 0; half < 2; half++) begin
        if (qubit + half < qubits_of(current.kind)) begin
          current.i_value.push_back(int'($signed(data[32*half+:16])));
          current.q_value.push_back(int'($signed(data[32*half+16+:16])));
        end
      end
      current.group_time[current.beats/2] = time_ps;
      current.last_time = time_ps;
      current.beats++;
      expected_beats = beats_of(current.kind);
      if (last) end_readout(current.beats != expected_beats);
      else if (current.beats == expected_beats) end_readout(1);
    endfunction

    // fe_rst_n sampled low: the readout in flight and every readout whose round is not out yet
    // may have been cut or dropped by the flush
    function void fe_cut();
      if (in_readout) begin
        current.ended = 1;
        current.damaged = 1;
        current.cut_in_flight = 1;
        in_readout = 0;
      end
      stray_armed = 0;
      if (!fe_reset_before) begin
        rdo_event event_item;
        event_item = new(EV_FLUSH, now());
        push_event(event_item);
      end
      foreach (events[index]) begin
        if (events[index].kind == EV_READOUT) begin
          rdo_readout readout;
          readout = events[index].readout;
          if (readout.round_index < 0 || readout.round_index >= round_seen_time.size()) begin
            if (!readout.uncertain) cut_readouts++;
            readout.uncertain = 1;
          end
        end
      end
      rounds_unknown = 1;
    endfunction

    // Expected feedback beat of one group from the specification, for free-order writes
    function feedback_guess_t guess_feedback(rdo_readout readout, int group, bit [31:0] ctrl_value,
                                             bit [31:0] codeword_value, int results);
      feedback_guess_t guess;
      guess.present = 0;
      guess.codewords = 0;
      guess.mask = 0;
      if (!ctrl_value[0] || 4 * group >= results) return guess;
      guess.present = 1;
      for (int lane = 0; lane < LANES; lane++) begin
        int qubit;
        int state;
        int unsigned word3;
        int codeword;
        qubit = 4 * group + lane;
        if (qubit < results) begin
          state =
              rdo_model_state(readout.kind, qubit, readout.i_value[qubit], readout.q_value[qubit]);
          word3 = rdo_model_read_cal_word(readout.kind, qubit, 3);
          codeword = 0;
          if (word3[29+state]) codeword = int'(codeword_value[4*(3*readout.kind+state)+:4]);
          guess.codewords |= codeword << (4 * lane);
          if (codeword != 0) guess.mask |= 1 << lane;
        end
      end
      return guess;
    endfunction

    // The block's beat for one group of the readout being fed. Its beats come next in the
    // queue with rising group numbers, and a beat presented after the next readout accepted
    // that group belongs to the next readout.
    function int find_dut_feedback(rdo_readout readout, int group, int from);
      longint limit;
      int previous;
      limit = NEVER;
      for (int index = 1; index < events.size(); index++) begin
        if (events[index].kind == EV_READOUT) begin
          if (events[index].readout.group_time[group] > 0) begin
            limit = events[index].readout.group_time[group];
          end
          break;
        end
      end
      previous = -1;
      for (int index = from; index < dut_feedback.size(); index++) begin
        if (dut_feedback[index].kind != readout.kind || dut_feedback[index].group <= previous ||
            dut_feedback[index].group > group || dut_feedback[index].time_ps >= limit) begin
          break;
        end
        if (dut_feedback[index].group == group) return index;
        previous = dut_feedback[index].group;
      end
      return -1;
    endfunction

    function void apply_write(rdo_event event_item);
      case (event_item.kind)
        EV_CTRL: begin
          rdo_model_set_ctrl(event_item.value);
          model_ctrl = event_item.value;
        end
        EV_CODEWORDS: begin
          rdo_model_set_codewords(event_item.value);
          model_codewords = event_item.value;
        end
        EV_NEXT_EXP: rdo_model_set_next_exp(event_item.value);
        EV_CAL: begin
          rdo_model_write_cal_word(event_item.kind_field, event_item.qubit, event_item.word,
                                   event_item.value);
        end
        EV_CLEAR_FLAGS: rdo_model_clear_flags(event_item.value);
        EV_CLEAR_COUNTER: rdo_model_clear_counter(event_item.word);
        default: ;
      endcase
      event_item.applied = 1;
    endfunction

    // CTRL and CODEWORDS writes not yet fed, oldest first
    function void pending_config_writes(ref rdo_event writes[$]);
      writes.delete();
      for (int index = 1; index < events.size(); index++) begin
        if (!events[index].applied &&
            (events[index].kind == EV_CTRL || events[index].kind == EV_CODEWORDS)) begin
          writes.push_back(events[index]);
        end
      end
    endfunction

    // Writes that completed before the group's later beat was accepted apply to it. Later
    // writes that completed before its feedback beat may apply too, in order, so the fewest
    // of them that give the beat the block sent are applied.
    function void resolve_config_writes(rdo_readout readout, int group, int position, int results);
      rdo_event writes[$];
      int index;
      int chosen;
      longint window_end;
      feedback_guess_t guess;
      bit [31:0] ctrl_value;
      bit [31:0] codeword_value;
      pending_config_writes(writes);
      index = 0;
      while (index < writes.size() && writes[index].time_ps <= readout.group_time[group]) begin
        apply_write(writes[index]);
        index++;
      end
      if (index == writes.size()) return;
      index = find_dut_feedback(readout, group, position);
      window_end = index >= 0 ? dut_feedback[index].time_ps : NEVER;
      ctrl_value = model_ctrl;
      codeword_value = model_codewords;
      chosen = -1;
      for (int count = 0; count <= writes.size(); count++) begin
        if (count > 0) begin
          if (writes[count-1].time_ps >= window_end) break;
          if (writes[count-1].kind == EV_CTRL) ctrl_value = writes[count-1].value;
          else codeword_value = writes[count-1].value;
        end
        guess = guess_feedback(readout, group, ctrl_value, codeword_value, results);
        if (index >= 0 ? guess.present && dut_feedback[index].codewords == guess.codewords &&
            dut_feedback[index].mask == guess.mask : !guess.present) begin
          chosen = count;
          break;
        end
      end
      if (trace && chosen < 0 && index >= 0) begin
        for (int other = group - 2; other <= group + 2; other++) begin
          if (other >= 0 && 4 * other < results) begin
            guess = guess_feedback(readout, other, 32'h5, model_codewords, results);
            $display("  group %0d with feedback on: %h %h; block sent %h %h for group %0d", other,
                     guess.codewords, guess.mask, dut_feedback[index].codewords,
                     dut_feedback[index].mask, group);
          end
        end
      end
      if (trace) begin
        $display(
            "[%0t] readout %0d group %0d: %0d pending writes, first at %0t, beat at %0t, %0d applied early",
            $time, readout.id, group, writes.size(), writes.size() > 0 ? writes[0].time_ps : 0,
            window_end, chosen);
      end
      for (int count = 0; count < chosen; count++) begin
        apply_write(writes[count]);
        free_writes_early++;
      end
    endfunction

    // Arrived results of a readout cut by a flush: every group that reached the core gave a
    // feedback beat, and with every codeword nonzero its mask shows the lanes that arrived
    function int arrived_results(rdo_readout readout);
      int groups;
      int last_mask;
      int lanes;
      longint limit;
      if (!model_ctrl[0]) begin
        rdo_log::fail($sformatf(
                      "readout %0d was cut with feedback off, so its arrival is unknown", readout.id
                      ));
      end
      // Beats of the first readout after the flush come after its first group arrived
      limit = NEVER;
      for (int index = 1; index < events.size(); index++) begin
        if (events[index].kind == EV_READOUT && !events[index].readout.uncertain) begin
          limit = events[index].readout.group_time[0];
          break;
        end
      end
      groups = 0;
      last_mask = 0;
      while (groups < dut_feedback.size() && groups < groups_of(
          readout.kind
      ) && dut_feedback[groups].kind == readout.kind && dut_feedback[groups].group == groups &&
          dut_feedback[groups].time_ps < limit) begin
        last_mask = dut_feedback[groups].mask;
        groups++;
      end
      if (groups == 0) return 0;
      lanes = 0;
      while (lanes < LANES && last_mask[lanes]) lanes++;
      if ((last_mask >> lanes) != 0) begin
        rdo_log::fail(
            $sformatf(
            "cut readout %0d: mask %h of its last group is not contiguous", readout.id, last_mask));
      end
      for (int group = 0; group + 1 < groups; group++) begin
        int full;
        full = 4 * group + 4 <= readout.results() ? 4'hF : 4'h0;
        if (dut_feedback[group].mask != full && full != 0) begin
          rdo_log::fail($sformatf(
                        "cut readout %0d: group %0d mask %h with a later group present",
                        readout.id,
                        group,
                        dut_feedback[group].mask
                        ));
        end
      end
      return 4 * (groups - 1) + lanes;
    endfunction

    function int lane_codeword(int kind, int qubit, int state);
      int unsigned word3;
      word3 = rdo_model_read_cal_word(kind, qubit, 3);
      if (!model_ctrl[0] || !word3[29+state]) return 0;
      return int'(model_codewords[4*(3*kind+state)+:4]);
    endfunction

    // A table write between the readout's first beat and its round may or may not be seen by
    // the result's lookup. The two choices give different states only when the write matters,
    // and then the codeword on the feedback port tells which state the block used.
    function void resolve_table_write(rdo_readout readout, int qubit, int position);
      for (int index = 1; index < events.size(); index++) begin
        rdo_event write_event;
        int unsigned old_word;
        int old_state;
        int new_state;
        int old_codeword;
        int new_codeword;
        int beat;
        int seen;
        write_event = events[index];
        if (write_event.kind != EV_CAL || write_event.applied ||
            write_event.kind_field != readout.kind || write_event.qubit != qubit) begin
          continue;
        end
        if (readout.round_index >= 0 && readout.round_index < round_seen_time.size() &&
            write_event.time_ps >= round_seen_time[readout.round_index] - longint'(vif.clk_ps)) begin
          continue;
        end
        old_word = rdo_model_read_cal_word(readout.kind, qubit, write_event.word);
        old_state =
            rdo_model_state(readout.kind, qubit, readout.i_value[qubit], readout.q_value[qubit]);
        old_codeword = lane_codeword(readout.kind, qubit, old_state);
        rdo_model_write_cal_word(readout.kind, qubit, write_event.word, write_event.value);
        new_state =
            rdo_model_state(readout.kind, qubit, readout.i_value[qubit], readout.q_value[qubit]);
        new_codeword = lane_codeword(readout.kind, qubit, new_state);
        rdo_model_write_cal_word(readout.kind, qubit, write_event.word, old_word);
        if (old_state == new_state && old_codeword == new_codeword) continue;
        if (old_codeword == new_codeword) begin
          rdo_log::fail($sformatf(
                        "table write to kind %0d qubit %0d in readout %0d: states %0d and %0d give one codeword, so the state used is unknown",
                        readout.kind,
                        qubit,
                        readout.id,
                        old_state,
                        new_state
                        ));
        end
        beat = find_dut_feedback(readout, qubit / 4, position);
        seen = beat >= 0 ? (dut_feedback[beat].codewords >> (4 * (qubit % 4))) & 15 : 0;
        if (seen == new_codeword) begin
          apply_write(write_event);
          free_writes_early++;
        end
      end
    endfunction

    function void feed_readout(rdo_readout readout, bit partial);
      int results;
      bit damaged;
      int position;
      results = readout.results();
      damaged = readout.damaged;
      compare();
      if (readout.uncertain && !partial) begin
        int arrived;
        if (exp_feedback.size() != 0) begin
          rdo_log::fail(
              $sformatf(
              "%0d feedback beats missing before cut readout %0d", exp_feedback.size(), readout.id
              ));
        end
        arrived = arrived_results(readout);
        if (arrived > results) begin
          rdo_log::fail($sformatf(
                        "cut readout %0d: feedback shows %0d results, %0d were sent",
                        readout.id,
                        arrived,
                        results
                        ));
        end
        if (arrived == 0) begin
          readout.dropped = 1;
          dropped_readouts++;
          return;
        end
        if (arrived < results) damaged = 1;

        // The flush's framing error is the one of the readout it cut; a readout that had
        // ended before, damaged or not, keeps its own
        if (arrived < results || readout.cut_in_flight) cut_damaged++;
        results = arrived;
      end

      // A NEXT_EXP write that the test found taken by this readout goes first
      for (int index = 1; index < events.size(); index++) begin
        if (events[index].kind == EV_READOUT) break;
        if (events[index].kind == EV_NEXT_EXP && events[index].taken_early &&
            !events[index].applied) begin
          apply_write(events[index]);
        end
      end

      rdo_model_readout_begin(readout.kind, int'(readout.first));
      position = 0;
      for (int group = 0; 4 * group < results; group++) begin
        if (!partial) resolve_config_writes(readout, group, position, results);
        for (int qubit = 4 * group; qubit < 4 * group + 4 && qubit < results; qubit++) begin
          if (!partial) resolve_table_write(readout, qubit, position);
          rdo_model_result(readout.i_value[qubit], readout.q_value[qubit]);
        end
        if (find_dut_feedback(readout, group, position) >= 0) begin
          position = find_dut_feedback(readout, group, position) + 1;
        end
      end
      if (!partial) begin
        rdo_model_readout_end(int'(damaged));
        readouts_fed++;
        if (damaged) damaged_fed++;
      end
      pull(readout, 0);
    endfunction

    // Expectations of the model, with the times that their latency counts from
    function void pull(rdo_readout readout, longint trailer_time);
      int kind;
      int group;
      int codeword_bits;
      int mask;
      bit [127:0] beats;
      int user;
      int outcome;
      int raw;
      int basis;
      int ok;
      int experiment;
      while (rdo_model_feedback_pop(
          kind, group, codeword_bits, mask
      ) != 0) begin
        feedback_beat_t beat;
        beat.kind = kind;
        beat.group = group;
        beat.codewords = codeword_bits;
        beat.mask = mask;
        beat.time_ps = (readout != null && group >= 0 && group < DATA_GROUPS) ?
            readout.group_time[group] : 0;
        exp_feedback.push_back(beat);
      end
      while (rdo_model_round_pop(
          beats, user
      ) != 0) begin
        round_t round;
        round.beats = beats;
        round.user = user;
        round.time_ps = readout != null ? readout.last_time : 0;
        round.tready_low_time = 0;
        exp_rounds.push_back(round);
      end
      while (rdo_model_logical_pop(
          outcome, raw, basis, ok, experiment
      ) != 0) begin
        logical_result_t result;
        result.outcome = outcome;
        result.raw = raw;
        result.basis = basis;
        result.ok = ok;
        result.experiment = experiment;
        result.time_ps = trailer_time;
        exp_logical.push_back(result);
      end
      compare();
    endfunction

    function int cycles_between(longint from, longint to);
      longint span;
      span = to - from;
      if (span <= 0) return 0;
      return int'((span + longint'(vif.clk_ps) - 1) / longint'(vif.clk_ps));
    endfunction

    function void compare();
      while (exp_feedback.size() > 0 && dut_feedback.size() > 0) begin
        feedback_beat_t expected;
        feedback_beat_t seen;
        int latency;
        expected = exp_feedback.pop_front();
        seen = dut_feedback.pop_front();
        if (trace) begin
          $display("feedback at %0t: kind %0d group %0d codewords %h mask %h, expected %h %h",
                   seen.time_ps, seen.kind, seen.group, seen.codewords, seen.mask,
                   expected.codewords, expected.mask);
        end
        if (seen.kind != expected.kind || seen.group != expected.group ||
            seen.codewords != expected.codewords || seen.mask != expected.mask) begin
          rdo_log::fail($sformatf(
                        "feedback kind %0d group %0d codewords %h mask %h, expected kind %0d group %0d codewords %h mask %h",
                        seen.kind,
                        seen.group,
                        seen.codewords,
                        seen.mask,
                        expected.kind,
                        expected.group,
                        expected.codewords,
                        expected.mask
                        ));
        end
        latency = cycles_between(expected.time_ps, seen.time_ps);
        if (expected.time_ps > 0) begin
          if (latency > worst_feedback_cycles) worst_feedback_cycles = latency;
          if (check_latency && latency > 12) begin
            rdo_log::fail(
                $sformatf(
                "feedback of group %0d presented %0d cycles after its beat", seen.group, latency));
          end
        end
        feedback_checked++;
      end
      while (exp_rounds.size() > 0 && dut_rounds.size() > 0) begin
        round_t expected;
        round_t seen;
        int latency;
        expected = exp_rounds.pop_front();
        seen = dut_rounds.pop_front();
        if (seen.beats != expected.beats || seen.user != expected.user) begin
          rdo_log::fail($sformatf(
                        "round %0d: beats %h marks %0d, expected %h marks %0d",
                        rounds_checked,
                        seen.beats,
                        seen.user,
                        expected.beats,
                        expected.user
                        ));
        end
        if (expected.time_ps > 0 && seen.tready_low_time < expected.time_ps) begin
          latency = cycles_between(expected.time_ps, seen.time_ps);
          if (latency > worst_round_cycles) worst_round_cycles = latency;
          if (check_latency && latency > 20) begin
            rdo_log::fail(
                $sformatf(
                "round %0d presented %0d cycles after its last result beat", rounds_checked, latency
                ));
          end
        end
        rounds_checked++;
      end
      while (exp_logical.size() > 0 && dut_logical.size() > 0) begin
        logical_result_t expected;
        logical_result_t seen;
        int latency;
        expected = exp_logical.pop_front();
        seen = dut_logical.pop_front();
        if (seen.outcome != expected.outcome || seen.raw != expected.raw ||
            seen.basis != expected.basis || seen.ok != expected.ok ||
            seen.experiment != expected.experiment) begin
          rdo_log::fail($sformatf(
                        "logical result outcome %0d raw %0d basis %0d ok %0d experiment %0d, expected %0d %0d %0d %0d %0d",
                        seen.outcome,
                        seen.raw,
                        seen.basis,
                        seen.ok,
                        seen.experiment,
                        expected.outcome,
                        expected.raw,
                        expected.basis,
                        expected.ok,
                        expected.experiment
                        ));
        end
        latency = expected.time_ps > 0 ? cycles_between(expected.time_ps, seen.time_ps) : 0;
        if (latency > worst_logical_cycles) worst_logical_cycles = latency;
        if (latency > 3) begin
          rdo_log::fail(
              $sformatf(
              "logical result %0d presented %0d cycles after its trailer", seen.experiment, latency
              ));
        end
        logical_checked++;
      end
      if (dut_feedback.size() > 4000 || dut_rounds.size() > 400 || dut_logical.size() > 200) begin
        rdo_log::fail($sformatf(
                      "outputs pile up without expectations: %0d feedback, %0d rounds, %0d logical",
                      dut_feedback.size(),
                      dut_rounds.size(),
                      dut_logical.size()
                      ));
      end
    endfunction

    function bit readout_ready(rdo_readout readout, bit forced);
      if (!readout.ended) return 0;
      if (forced) return 1;
      if (readout.uncertain) return 0;
      if (readout.round_index < 0) return 0;
      if (round_seen_time.size() <= readout.round_index) return 0;
      return now() >= round_seen_time[readout.round_index] + 16 * longint'(vif.clk_ps);
    endfunction

    // Feeds the model in arrival order as far as the block's outputs allow
    function void pump(bit forced);
      while (events.size() > 0) begin
        rdo_event event_item;
        event_item = events[0];
        if (!event_item.applied) begin
          case (event_item.kind)
            EV_READOUT: begin
              if (!readout_ready(event_item.readout, forced)) return;
              feed_readout(event_item.readout, 0);
            end
            EV_STRAY: begin
              rdo_model_stray();
              strays_fed++;
            end
            EV_FLUSH: begin
              // A flush counts one framing error. A readout that it cut counted it already;
              // otherwise the model takes it as a stray framing entry.
              if (cut_damaged == 0) rdo_model_stray();
              cut_damaged = 0;
              flushes_fed++;
            end
            EV_DECODER: begin
              rdo_model_decoder_beat(event_item.value, event_item.user, event_item.last);
              decoder_beats_fed++;
              pull(null, event_item.time_ps);
            end
            default: apply_write(event_item);
          endcase
        end
        void'(events.pop_front());
        pull(null, 0);
      end
    endfunction

    // Quiet point: everything fed, every output matched
    function void settle();
      pump(1);
      if (events.size() != 0) rdo_log::fail("settle while a readout is still arriving");
      compare();
      if (exp_feedback.size() != 0 || exp_rounds.size() != 0 || exp_logical.size() != 0) begin
        rdo_log::fail($sformatf(
                      "missing outputs: %0d feedback beats, %0d rounds, %0d logical results",
                      exp_feedback.size(),
                      exp_rounds.size(),
                      exp_logical.size()
                      ));
      end
      if (dut_feedback.size() != 0 || dut_rounds.size() != 0 || dut_logical.size() != 0) begin
        rdo_log::fail($sformatf(
                      "unexpected outputs: %0d feedback beats, %0d rounds, %0d logical results",
                      dut_feedback.size(),
                      dut_rounds.size(),
                      dut_logical.size()
                      ));
      end
      if (round_beat != 0) rdo_log::fail($sformatf("a round stopped after %0d beats", round_beat));
      rounds_unknown  = 0;
      promised_rounds = round_seen_time.size();
    endfunction

    // Core reset at edge R + 1: what came out must be a prefix of the expectations, and the rest
    // is dropped with the model's state
    function void core_reset_sync(longint cut_time);
      while (events.size() > 0) begin
        rdo_event event_item;
        event_item = events[0];
        if (event_item.time_ps >= cut_time) break;
        if (!event_item.applied) begin
          case (event_item.kind)
            EV_READOUT: begin
              // A flush that ended before the core reset may have sent the cut readout's
              // round, so with feed_cut_at_reset its feedback beats give its results
              if (event_item.readout.ended &&
                  (!event_item.readout.uncertain || feed_cut_at_reset)) begin
                feed_readout(event_item.readout, 0);
              end else begin
                feed_readout(event_item.readout, 1);
              end
            end
            EV_STRAY: rdo_model_stray();
            EV_FLUSH: begin
              if (cut_damaged == 0) rdo_model_stray();
              cut_damaged = 0;
            end
            EV_DECODER: rdo_model_decoder_beat(event_item.value, event_item.user, event_item.last);
            default: apply_write(event_item);
          endcase
        end
        void'(events.pop_front());
        pull(null, 0);
      end
      compare();
      if (dut_feedback.size() != 0 || dut_rounds.size() != 0 || dut_logical.size() != 0) begin
        rdo_log::fail($sformatf(
                      "before the core reset the block sent %0d feedback beats, %0d rounds and %0d logical results that were not expected",
                      dut_feedback.size(),
                      dut_rounds.size(),
                      dut_logical.size()
                      ));
      end
      expectations_dropped += exp_feedback.size() + exp_rounds.size() + exp_logical.size();
      exp_feedback.delete();
      exp_rounds.delete();
      exp_logical.delete();
      foreach (events[index]) begin
        if (events[index].kind == EV_READOUT) dropped_readouts++;
      end
      events.delete();
      rdo_model_reset();
      reset_registers();
      round_beat = 0;
      round_seen_time.delete();
      promised_rounds = 0;
      rounds_unknown  = 0;
      if (in_readout) in_readout = 0;
      stray_armed = 0;
      discard = 1;
      discard_saw_low = 0;
      core_released = 0;
    endfunction

    // Monitors

    task run_fe();
      forever begin
        bit accepted;
        bit reset_low;
        bit tready;
        @(posedge vif.fe_clk);
        reset_low = !vif.fe_rst_n;
        tready = vif.result_axis_tready;
        accepted = vif.result_axis_tvalid && tready;
        if (discard) begin
          if (!tready) discard_saw_low = 1;
          else if (discard_saw_low && core_released) discard = 0;
        end
        if (accepted && powered) begin
          if (lose_beats > 0 || discard) begin
            if (in_readout) begin
              current.ended = 1;
              current.damaged = 1;
              in_readout = 0;
            end
          end else begin
            rx_beat(vif.result_axis_tdata, vif.result_axis_tlast, vif.result_axis_tuser, now());
          end
        end
        if (lose_beats > 0) lose_beats--;
        if (reset_low && powered) begin
          fe_cut();
          lose_beats = 1;
        end
        fe_reset_before = reset_low;
      end
    endtask

    // Edge R samples rst_n low first, edge H high again. Outputs sampled from edge R + 1
    // through H + 1 are quiet, so nothing is collected there.
    task run_clk();
      forever begin
        bit reset_low;
        bit quiet;
        @(posedge vif.clk);
        reset_low = !vif.rst_n;
        quiet = !rst_before || !rst_before2;
        if (powered && !quiet) collect();
        if (powered && sync_due) begin
          sync_due = 0;
          core_reset_sync(now());
        end
        if (reset_low && rst_before) begin
          sync_due = powered;
        end
        if (rst_before && !rst_before2) begin
          powered = 1;
          core_released = 1;
        end
        rst_before2 = rst_before;
        rst_before  = !reset_low;
        if (powered) pump(0);
      end
    endtask

    function void collect();
      longint present;
      present = now() - longint'(vif.clk_ps);
      if (vif.feedback_valid) begin
        feedback_beat_t beat;
        beat.kind = int'(vif.feedback_kind);
        beat.group = int'(vif.feedback_group);
        beat.codewords = int'(vif.feedback_codewords);
        beat.mask = int'(vif.feedback_mask);
        beat.time_ps = present;
        dut_feedback.push_back(beat);
      end
      if (vif.logical_valid) begin
        logical_result_t result;
        result.outcome = int'(vif.logical_outcome);
        result.raw = int'(vif.logical_raw);
        result.basis = int'(vif.logical_basis);
        result.ok = int'(vif.logical_ok);
        result.experiment = int'(vif.logical_experiment);
        result.time_ps = present;
        dut_logical.push_back(result);
      end
      if (sync_due) return;
      if (!vif.round_axis_tready) round_tready_low = now();
      if (vif.round_axis_tvalid && vif.round_axis_tready) begin
        round_beats[32*round_beat+:32] = vif.round_axis_tdata;
        if (round_beat == 0) round_user = int'(vif.round_axis_tuser);
        round_beat++;
        if (vif.round_axis_tlast || round_beat == ROUND_BEATS) begin
          round_t round;
          if (!vif.round_axis_tlast || round_beat != ROUND_BEATS) begin
            rdo_log::fail($sformatf(
                          "round of %0d beats, TLAST %0d", round_beat, vif.round_axis_tlast));
          end
          round.beats = round_beats;
          round.user = round_user;
          round.time_ps = present;
          round.tready_low_time = round_tready_low;
          dut_rounds.push_back(round);
          round_seen_time.push_back(now());
          round_beat = 0;
        end
      end
      if (vif.decoder_axis_tvalid && vif.decoder_axis_tready) begin
        rdo_event event_item;
        event_item = new(EV_DECODER, now());
        event_item.value = vif.decoder_axis_tdata;
        event_item.user = int'(vif.decoder_axis_tuser);
        event_item.last = int'(vif.decoder_axis_tlast);
        push_event(event_item);
      end
    endfunction

    function void report();
      $display("scoreboard: %0d feedback beats, %0d rounds, %0d logical results checked",
               feedback_checked, rounds_checked, logical_checked);
      $display(
          "scoreboard: %0d readouts fed (%0d damaged), %0d stray runs, %0d decoder beats, %0d cut, %0d dropped, %0d expectations dropped by reset",
          readouts_fed, damaged_fed, strays_fed, decoder_beats_fed, cut_readouts, dropped_readouts,
          expectations_dropped);
      $display("latency: worst feedback %0d clk cycles, worst round %0d, worst logical %0d",
               worst_feedback_cycles, worst_round_cycles, worst_logical_cycles);
    endfunction

  endclass

endpackage
