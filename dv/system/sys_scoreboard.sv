// Monitors of the decoder link and the result ports, checked against both models
package sys_scoreboard_pkg;
  import ufd_rdo_pkg::*;
  import sys_tb_pkg::*;
  import sys_stimulus_pkg::*;

  // A pairing entry whose result has not come after this long means a stalled link
  localparam longint OVERDUE_PS = 1_000_000_000;
  localparam int OVERDUE_CHECK_CYCLES = 256;

  class sys_scoreboard;
    virtual sys_tb_if               vif;

    // Outputs seen and not yet matched, and what the model owes for them
    seen_round_t                    seen_rounds           [$];
    sys_readout                     fed_readouts          [$];
    feedback_beat_t                 seen_feedback         [$];
    seen_logical_t                  seen_logicals         [$];
    expected_logical_t              expected_logicals     [$];
    sys_pair_record                 pair_records          [$];

    // Whether the block has an experiment open, and whether a sequence error opened it
    bit                             experiment_open;
    bit                             sequence_opened;

    // Decoder beats held back from the model while a cut readout is unresolved
    decoder_beat_t                  held_beats            [$];
    bit                             hold;

    // After a core reset, until new traffic starts, nothing may come out
    bit                             quiet;
    bit                             armed;
    bit                             reset_sampled;
    bit                             in_reset;
    longint                         core_resets;

    // Beats of the round and trailer in progress
    bit                [     127:0] round_beats;
    int                             round_beat;
    int                             round_user;
    int                             trailer_beat;
    bit                             record_error;

    // Previous cycle of each stream, for the hold rule
    bit                             round_stalled;
    bit                [AXIS_W+2:0] round_payload;
    bit                             decoded_stalled;
    bit                [AXIS_W+1:0] decoded_payload;

    // Counts
    longint                         rounds_matched;
    longint                         rounds_independent;
    longint                         final_rounds_checked;
    longint                         round_beats_seen;
    longint                         records_seen;
    longint                         trailers_seen;
    longint                         feedback_matched;
    longint                         logical_matched;
    longint                         pair_records_made;
    longint                         pair_records_dropped;
    longint                         readouts_fed;
    longint                         cut_readouts_fed;
    longint                         clean_results;
    longint                         logical_failures;
    longint                         decoder_error_results;
    longint                         misread_results;
    longint                         results_after_reset;

    function new(virtual sys_tb_if vif);
      this.vif = vif;
      hold = 0;
      quiet = 0;
      armed = 0;
      experiment_open = 0;
      sequence_opened = 0;
      reset_sampled = 0;
      in_reset = 0;
      core_resets = 0;
      rounds_matched = 0;
      rounds_independent = 0;
      final_rounds_checked = 0;
      round_beats_seen = 0;
      records_seen = 0;
      trailers_seen = 0;
      feedback_matched = 0;
      logical_matched = 0;
      pair_records_made = 0;
      pair_records_dropped = 0;
      readouts_fed = 0;
      cut_readouts_fed = 0;
      clean_results = 0;
      logical_failures = 0;
      decoder_error_results = 0;
      misread_results = 0;
      results_after_reset = 0;
      clear_progress();
    endfunction

    function void clear_progress();
      round_beat = 0;
      round_user = 0;
      round_beats = '0;
      trailer_beat = 0;
      record_error = 0;
      round_stalled = 0;
      decoded_stalled = 0;
    endfunction

    // Every clk edge: sample the ports, then act on a core reset seen at the edge before
    task run();
      forever begin
        @(posedge vif.clk);
        if (armed) sample ();
        if (armed && vif.clk_cycle % longint'(OVERDUE_CHECK_CYCLES) == 0) check_overdue();
        if (reset_sampled) begin
          if (armed && !in_reset) core_resets++;
          core_reset();
        end
        in_reset = reset_sampled;
        reset_sampled = !vif.rst_n;
      end
    endtask

    function void sample ();
      sys_log::check(
          vif.dec_rst_n === !reset_sampled, $sformatf(
          "dec_rst_n %0b where rst_n was %0b at the edge before", vif.dec_rst_n, !reset_sampled));
      if (quiet) check_quiet();
      check_hold_rule();
      if (vif.feedback_valid) sample_feedback();
      if (vif.logical_valid) sample_logical();
      if (vif.decoded_tvalid && vif.decoded_tready) sample_decoded();
      if (vif.round_tvalid && vif.round_tready) sample_round();
      match_all();
    endfunction

    function void check_overdue();
      if (pair_records.size() == 0) return;
      if (longint'($time) - pair_records[0].fed_time_ps > OVERDUE_PS) begin
        sys_log::fail($sformatf(
                      "no logical result for experiment %0d within %0d us of its data readout (%0d decoder beats owed)",
                      pair_records[0].experiment,
                      OVERDUE_PS / 1000000,
                      ufd_model_out_count()
                      ));
      end
    endfunction

    function void check_quiet();
      if (vif.round_tvalid || vif.decoded_tvalid || vif.logical_valid || vif.feedback_valid) begin
        sys_log::fail($sformatf(
                      "output after the core reset and before new traffic: round %0b, decoder %0b, logical %0b, feedback %0b",
                      vif.round_tvalid,
                      vif.decoded_tvalid,
                      vif.logical_valid,
                      vif.feedback_valid
                      ));
      end
    endfunction

    // A source holds its payload while TVALID is high and TREADY low
    function void check_hold_rule();
      bit [AXIS_W+2:0] round_now = {vif.round_tuser, vif.round_tlast, vif.round_tdata};
      bit [AXIS_W+1:0] decoded_now = {vif.decoded_tuser, vif.decoded_tlast, vif.decoded_tdata};
      if (round_stalled) begin
        sys_log::check(vif.round_tvalid && round_now == round_payload,
                       "round_axis dropped or changed a beat that waited");
      end
      if (decoded_stalled) begin
        sys_log::check(vif.decoded_tvalid && decoded_now == decoded_payload,
                       "the decoder dropped or changed an output beat that waited");
      end
      round_stalled   = vif.round_tvalid && !vif.round_tready;
      round_payload   = round_now;
      decoded_stalled = vif.decoded_tvalid && !vif.decoded_tready;
      decoded_payload = decoded_now;
    endfunction

    function void sample_feedback();
      feedback_beat_t beat;
      beat.kind = int'(vif.feedback_kind);
      beat.group = int'(vif.feedback_group);
      beat.codewords = int'(vif.feedback_codewords);
      beat.mask = int'(vif.feedback_mask);
      seen_feedback.push_back(beat);
    endfunction

    function void sample_logical();
      seen_logical_t result;
      result.outcome = int'(vif.logical_outcome);
      result.raw = int'(vif.logical_raw);
      result.basis = int'(vif.logical_basis);
      result.ok = int'(vif.logical_ok);
      result.experiment = int'(vif.logical_experiment);
      result.time_ps = longint'($time);
      seen_logicals.push_back(result);
    endfunction

    // Decoder output: checked against the decoder model at once, then passed to the readout model
    function void sample_decoded();
      int data;
      int user;
      int last;
      decoder_beat_t beat;
      beat.data = vif.decoded_tdata;
      beat.user = int'(vif.decoded_tuser);
      beat.last = int'(vif.decoded_tlast);
      if (ufd_model_out_pop(data, user, last) == 0) begin
        sys_log::fail(
            $sformatf(
            "decoder beat %h user %0d last %0d with none expected", beat.data, beat.user, beat.last
            ));
      end
      sys_log::check(int'(beat.data) == data && beat.user == user && beat.last == last, $sformatf(
                     "decoder beat %h user %0d last %0d, expected %h user %0d last %0d",
                     beat.data,
                     beat.user,
                     beat.last,
                     data,
                     user,
                     last
                     ));
      if (beat.user != 0) begin
        sys_log::check(beat.last == int'(trailer_beat == TRAILER_STATUS_BEAT), $sformatf(
                       "trailer beat %0d with TLAST %0d", trailer_beat, beat.last));
        trailer_beat = beat.last != 0 ? 0 : trailer_beat + 1;
        if (beat.last != 0) trailers_seen++;
      end else begin
        sys_log::check(trailer_beat == 0, "a record inside a trailer");
        records_seen++;
      end
      if (hold) held_beats.push_back(beat);
      else feed_decoder(beat);
    endfunction

    function void feed_decoder(decoder_beat_t beat);
      expected_logical_t expected;
      int waiting;
      if (beat.user == 0) begin
        if (beat.data[RECORD_ERROR]) record_error = 1;
        rdo_model_decoder_beat(beat.data, beat.user, beat.last);
        return;
      end
      if (beat.last == 0) begin
        rdo_model_decoder_beat(beat.data, beat.user, beat.last);
        return;
      end

      // The ninth trailer beat closes the oldest pairing entry, if there is one
      waiting = rdo_model_pair_count();
      rdo_model_decoder_beat(beat.data, beat.user, beat.last);
      if (rdo_model_logical_pop(
              expected.outcome, expected.raw, expected.basis, expected.ok, expected.experiment
          ) == 0) begin
        sys_log::fail("the readout model gave no logical result for a trailer");
      end
      expected.record = null;
      if (waiting > 0) begin
        if (pair_records.size() == 0) sys_log::fail("pairing records out of step with the model");
        expected.record = pair_records.pop_front();
      end
      expected.decoder_error = record_error || beat.data[TRAILER_ERROR_HI:TRAILER_ERROR_LO] != 0;
      record_error = 0;
      expected_logicals.push_back(expected);
    endfunction

    function void sample_round();
      int user = int'(vif.round_tuser);
      round_beats_seen++;
      ufd_model_beat(int'(vif.round_tdata), int'(vif.round_tlast), user);
      round_beats[32*round_beat+:32] = vif.round_tdata;
      sys_log::check(vif.round_tlast == (round_beat == ROUND_BEATS - 1), $sformatf(
                     "round beat %0d with TLAST %0b", round_beat, vif.round_tlast));
      if (round_beat == 0) round_user = user;
      sys_log::check(user == round_user, $sformatf(
                     "round marks %0d on beat %0d, %0d on beat 0", user, round_beat, round_user));
      if (round_beat == ROUND_BEATS - 1) begin
        seen_round_t round;
        round.beats = round_beats;
        round.user = round_user;
        round.time_ps = longint'($time);
        seen_rounds.push_back(round);
        round_beat = 0;
      end else begin
        round_beat++;
      end
    endfunction

    // Matching, oldest first, as far as both sides have arrived
    function void match_all();
      match_rounds();
      match_feedback();
      match_logicals();
    endfunction

    function void match_rounds();
      bit [127:0] beats;
      int user;
      while (seen_rounds.size() > 0) begin
        seen_round_t seen;
        sys_readout  readout;
        if (rdo_model_round_pop(beats, user) == 0) break;
        seen = seen_rounds.pop_front();
        if (fed_readouts.size() == 0) sys_log::fail("rounds out of step with the fed readouts");
        readout = fed_readouts.pop_front();
        sys_log::check(seen.beats == beats && seen.user == user, $sformatf(
                       "round of experiment %0d readout %0d: %h marks %0d, model %h marks %0d",
                       readout.experiment,
                       readout.round,
                       seen.beats,
                       seen.user,
                       beats,
                       user
                       ));
        if (readout.independent) begin
          sys_log::check(seen.beats == readout.expected_beats, $sformatf(
                         "round of experiment %0d readout %0d: %h, from the noise %h",
                         readout.experiment,
                         readout.round,
                         seen.beats,
                         readout.expected_beats
                         ));
          rounds_independent++;
          if (readout.kind == int'(KIND_DATA)) final_rounds_checked++;
        end
        rounds_matched++;
      end
    endfunction

    function void match_feedback();
      int kind;
      int group;
      int codewords;
      int mask;
      while (seen_feedback.size() > 0) begin
        feedback_beat_t seen;
        if (rdo_model_feedback_pop(kind, group, codewords, mask) == 0) break;
        seen = seen_feedback.pop_front();
        sys_log::check(
            seen.kind == kind && seen.group == group && seen.codewords == codewords &&
                       seen.mask == mask,
            $sformatf(
            "feedback kind %0d group %0d codewords %h mask %h, model %0d %0d %h %h",
            seen.kind,
            seen.group,
            seen.codewords,
            seen.mask,
            kind,
            group,
            codewords,
            mask
            ));
        feedback_matched++;
      end
    endfunction

    function void match_logicals();
      while (seen_logicals.size() > 0 && expected_logicals.size() > 0) begin
        seen_logical_t seen = seen_logicals.pop_front();
        expected_logical_t expected = expected_logicals.pop_front();
        sys_log::check(
            seen.outcome == expected.outcome && seen.raw == expected.raw &&
                       seen.basis == expected.basis && seen.ok == expected.ok &&
                       seen.experiment == expected.experiment,
            $sformatf(
            "logical result outcome %0d raw %0d basis %0d ok %0d number %0d, model %0d %0d %0d %0d %0d",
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
        check_logical_record(seen, expected);
        logical_matched++;
      end
    endfunction

    // Checks that come from the stimulus rather than from the model
    function void check_logical_record(seen_logical_t seen, expected_logical_t expected);
      sys_pair_record record = expected.record;
      string name;
      if (record == null) begin
        sys_log::check(seen.ok == 0, "logical_ok high for a trailer without a pairing entry");
        return;
      end
      name = $sformatf("logical result of experiment %0d", record.experiment);
      if (record.closed_early) begin
        sys_log::check(seen.ok == 0, {name, ": logical_ok high after a closure by a first mark"});
        return;
      end
      sys_log::check(seen.basis == record.basis, $sformatf(
                     "%s: basis %0d, sent in basis %0d", name, seen.basis, record.basis));
      if (record.data_cut || record.sequence_opened) begin
        sys_log::check(seen.ok == 0, {
                       name, ": logical_ok high after a cut data readout or a sequence error"});
        return;
      end
      sys_log::check(seen.raw == int'(record.raw), $sformatf(
                     "%s: raw parity %0d, the data outcomes give %0d", name, seen.raw, record.raw));
      if (!record.clean) return;
      sys_log::check(
          seen.ok == int'(!expected.decoder_error), $sformatf(
          "%s: logical_ok %0d with decoder error %0d", name, seen.ok, expected.decoder_error));
      if (expected.decoder_error) begin
        decoder_error_results++;
        return;
      end
      clean_results++;
      if (record.after_reset) results_after_reset++;
      if (record.data_misreads != 0) misread_results++;
      if (seen.outcome != int'(record.logical_value)) logical_failures++;
    endfunction

    // A readout as the core received it goes to the readout model, with a record of each
    // pairing entry that it pushes
    function void feed_readout(sys_readout readout, sys_experiment experiment, int results,
                               bit damaged);
      int entries_before = rdo_model_pair_count();
      int pushes;
      if (!experiment_open || readout.first) sequence_opened = !readout.first;
      experiment_open = readout.kind == int'(KIND_MEASURE);
      rdo_model_readout_begin(readout.kind, int'(readout.first));
      for (int qubit = 0; qubit < results; qubit++) begin
        rdo_model_result(readout.i_value[qubit], readout.q_value[qubit]);
      end
      rdo_model_readout_end(int'(damaged));
      pushes = rdo_model_pair_count() - entries_before;
      for (int push = 0; push < pushes; push++) begin
        if (push == pushes - 1 && readout.kind == int'(KIND_DATA)) begin
          pair_records.push_back(data_record(experiment, damaged));
        end else begin
          sys_pair_record record = new(-1, 0);
          record.closed_early = 1;
          pair_records.push_back(record);
        end
        pair_records_made++;
      end
      fed_readouts.push_back(readout);
      readouts_fed++;
      if (damaged) cut_readouts_fed++;
      match_all();
    endfunction

    function sys_pair_record data_record(sys_experiment experiment, bit damaged);
      sys_pair_record record = new(experiment.id, experiment.basis);
      record.data_cut = damaged;
      record.clean = experiment.clean;
      record.after_reset = experiment.after_reset;
      record.sequence_opened = sequence_opened;
      record.raw = experiment.raw_read;
      record.logical_value = experiment.logical_value;
      record.data_misreads = experiment.data_misreads;
      return record;
    endfunction

    // The feedback beats left over after every earlier readout tell how many groups of a cut
    // readout reached the core. Returns that group count.
    function int resolve_cut(sys_readout readout, sys_experiment experiment, int beats_accepted);
      int groups;
      int results;
      match_all();
      groups = seen_feedback.size();
      foreach (seen_feedback[index]) begin
        sys_log::check(
            seen_feedback[index].group == index && seen_feedback[index].kind == readout.kind,
            $sformatf(
            "cut readout: feedback beat %0d names group %0d of kind %0d",
            index,
            seen_feedback[index].group,
            seen_feedback[index].kind
            ));
      end
      sys_log::check(2 * groups <= beats_accepted + 1, $sformatf(
                     "cut readout: %0d groups fed back after %0d beats", groups, beats_accepted));
      results = 2 * groups > beats_accepted ? 2 * beats_accepted : 4 * groups;
      if (results > qubits_of(readout.kind)) results = qubits_of(readout.kind);
      if (groups > 0) begin
        readout.cut = 1;
        readout.results = results;
        readout.independent = 0;
        feed_readout(readout, experiment, results, 1);
      end else begin
        // The flush counts its framing error with no readout to damage
        rdo_model_stray();
      end
      release_hold();
      return groups;
    endfunction

    function void release_hold();
      hold = 0;
      while (held_beats.size() > 0) feed_decoder(held_beats.pop_front());
      match_all();
    endfunction

    // Core reset: whatever was seen must have been matched, and whatever is owed is dropped
    function void core_reset();
      match_all();
      sys_log::check(seen_rounds.size() == 0 && seen_logicals.size() == 0, $sformatf(
                     "at a core reset: %0d rounds and %0d logical results seen without a model match",
                     seen_rounds.size(),
                     seen_logicals.size()
                     ));

      // Feedback of the readout in flight, which the model never sees
      foreach (seen_feedback[index]) begin
        sys_log::check(
            seen_feedback[index].group == index &&
                       seen_feedback[index].kind == seen_feedback[0].kind,
            $sformatf(
            "at a core reset: feedback beat %0d of the readout in flight names group %0d",
            index,
            seen_feedback[index].group
            ));
      end
      seen_feedback.delete();
      pair_records_dropped += longint'(pair_records.size() + expected_logicals.size());
      fed_readouts.delete();
      pair_records.delete();
      expected_logicals.delete();
      held_beats.delete();
      hold = 0;
      experiment_open = 0;
      sequence_opened = 0;
      clear_progress();
      rdo_model_reset();
      ufd_model_reset();
      armed = 1;
      quiet = 1;
    endfunction

    function bit drained();
      return seen_rounds.size() == 0 && seen_feedback.size() == 0 && seen_logicals.size() == 0 &&
          expected_logicals.size() == 0 && pair_records.size() == 0 && fed_readouts.size() == 0 &&
          ufd_model_out_count() == 0 && !hold;
    endfunction

    // Nothing may be owed once the traffic has drained
    function void final_check();
      bit [127:0] beats;
      int user;
      int kind;
      int group;
      int codewords;
      int mask;
      sys_log::check(drained(), $sformatf(
                     "not drained: seen %0d rounds, %0d feedback, %0d logical; owed %0d logical, %0d entries, %0d rounds, %0d decoder beats",
                     seen_rounds.size(),
                     seen_feedback.size(),
                     seen_logicals.size(),
                     expected_logicals.size(),
                     pair_records.size(),
                     fed_readouts.size(),
                     ufd_model_out_count()
                     ));
      sys_log::check(rdo_model_round_pop(beats, user) == 0, "the model owes a round never sent");
      sys_log::check(rdo_model_feedback_pop(kind, group, codewords, mask) == 0,
                     "the model owes a feedback beat never sent");
      sys_log::check(pair_records_made == logical_matched + pair_records_dropped, $sformatf(
                     "%0d pairing entries made, %0d logical results, %0d dropped by reset",
                     pair_records_made,
                     logical_matched,
                     pair_records_dropped
                     ));
    endfunction

    function string rate_line();
      real rate = clean_results > 0 ? 100.0 * real'(logical_failures) / real'(clean_results) : 0.0;
      return $sformatf(
          "logical failure rate: %0d of %0d clean experiments (%.2f %%), %0d with a data misread, %0d with a decoder error",
          logical_failures,
          clean_results,
          rate,
          misread_results,
          decoder_error_results
      );
    endfunction

    function string count_line();
      return $sformatf(
          "rounds %0d (%0d against the noise, %0d final), records %0d, trailers %0d, feedback %0d, logical results %0d, cut readouts %0d, core resets %0d",
          rounds_matched,
          rounds_independent,
          final_rounds_checked,
          records_seen,
          trailers_seen,
          feedback_matched,
          logical_matched,
          cut_readouts_fed,
          core_resets
      );
    endfunction
  endclass

endpackage
