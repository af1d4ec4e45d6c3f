// Round sink with backpressure, and a behavioural stand-in for the decoder's output stream
package rdo_tb_decoder_pkg;
  import ufd_rdo_pkg::*;
  import rdo_tb_pkg::*;

  class rdo_round_sink;
    virtual rdo_tb_if vif;
    int               stall_percent;
    int               stall_window;
    int               stall_left;
    bit               hold_low;
    longint           low_cycles;

    function new(virtual rdo_tb_if vif);
      this.vif = vif;
      stall_percent = 0;
      stall_window = 0;
      stall_left = 0;
      hold_low = 0;
      low_cycles = 0;
    endfunction

    function bit next_ready();
      if (hold_low) return 0;
      if (stall_left > 0) begin
        stall_left--;
        return 0;
      end
      if (stall_window > 0 && urange(0, 199) == 0) begin
        stall_left = urange(1, stall_window);
        return 0;
      end
      return !(stall_percent > 0 && chance(stall_percent));
    endfunction

    task run();
      vif.round_axis_tready = 0;
      forever begin
        @(posedge vif.clk);
        #1;
        vif.round_axis_tready = next_ready();
        if (!vif.round_axis_tready) low_cycles++;
      end
    endtask
  endclass

  // An experiment closed by the stand-in, waiting for its records and trailer
  class rdo_decoder_job;
    int     rounds;
    int     count;
    int     error_bits;
    bit     record_error;
    longint release_time;
  endclass

  typedef struct {
    bit [31:0] data;
    bit        user;
    bit        last;
  } decoder_beat_t;

  class rdo_decoder;
    virtual rdo_tb_if vif;

    int               delay_min;
    int               delay_max;
    int               flip_percent;

    // Planted faults, each for the next experiment that closes
    int               count_offset_next;
    int               error_bits_next;
    bit               record_error_next;

    // Experiment tracking as the decoder does it
    bit               open;
    int               rounds;
    int               round_beat;
    int               round_marks;

    rdo_decoder_job   jobs              [$];
    decoder_beat_t    beats             [$];
    bit               driving;

    longint           rounds_taken;
    longint           experiments;
    longint           made_up;
    longint           dropped_rounds;
    longint           trailers_sent;
    longint           orphan_trailers;
    longint           wrong_counts;
    longint           error_trailers;
    longint           error_records;
    longint           resets_seen;

    function new(virtual rdo_tb_if vif);
      this.vif = vif;
      delay_min = 2;
      delay_max = 40;
      flip_percent = 30;
      count_offset_next = 0;
      error_bits_next = 0;
      record_error_next = 0;
      driving = 0;
      rounds_taken = 0;
      experiments = 0;
      made_up = 0;
      dropped_rounds = 0;
      trailers_sent = 0;
      orphan_trailers = 0;
      wrong_counts = 0;
      error_trailers = 0;
      error_records = 0;
      resets_seen = 0;
      forget();
    endfunction

    function void forget();
      open = 0;
      rounds = 0;
      round_beat = 0;
      round_marks = 0;
      jobs.delete();
      beats.delete();
    endfunction

    function bit idle();
      return jobs.size() == 0 && beats.size() == 0 && !driving && round_beat == 0;
    endfunction

    function void close(int extra_rounds, int error_bits);
      rdo_decoder_job job;
      job = new();
      job.rounds = rounds + extra_rounds;
      job.count = job.rounds + count_offset_next;
      if (count_offset_next != 0) wrong_counts++;
      job.error_bits = error_bits | error_bits_next;
      if (job.error_bits != 0) error_trailers++;
      job.record_error = record_error_next;
      if (record_error_next) error_records++;
      count_offset_next = 0;
      error_bits_next = 0;
      record_error_next = 0;
      job.release_time = longint'($time) +
          longint'(urange(delay_min, delay_max)) * longint'(vif.clk_ps);
      jobs.push_back(job);
      experiments++;
      open   = 0;
      rounds = 0;
    endfunction

    // Marks of one round, handled as in the decoder's Experiments table
    function void take_round(int marks);
      rounds_taken++;
      if (marks[0]) begin
        if (open) begin
          made_up++;
          close(1, 4'b1100);
        end
        open   = 1;
        rounds = 0;
      end
      if (!open) begin
        dropped_rounds++;
        return;
      end
      rounds++;
      if (marks[1]) close(0, 0);
    endfunction

    // A trailer that no experiment asked for
    function void orphan_trailer();
      rdo_decoder_job job;
      job = new();
      job.rounds = -1;
      job.count = urange(1, 50);
      job.error_bits = 0;
      job.record_error = 0;
      job.release_time = longint'($time);
      jobs.push_back(job);
      orphan_trailers++;
    endfunction

    // One record outside the normal flow; its flips count towards the next trailer
    function void extra_record();
      decoder_beat_t beat;
      beat.data = 32'($urandom) & 32'h3FFFF;
      beat.user = 0;
      beat.last = 0;
      beats.push_back(beat);
    endfunction

    function void expand(rdo_decoder_job job);
      for (int round = 0; round < job.rounds; round++) begin
        decoder_beat_t beat;
        beat.data = 32'(round) & 32'hFFFF;
        beat.data[RECORD_FLIP_X] = chance(flip_percent);
        beat.data[RECORD_FLIP_Z] = chance(flip_percent);
        beat.data[RECORD_ERROR] = job.record_error && round == job.rounds / 2;
        beat.user = 0;
        beat.last = 0;
        beats.push_back(beat);
      end
      for (int index = 0; index < TRAILER_BEATS; index++) begin
        decoder_beat_t beat;
        beat.data = $urandom;
        beat.user = 1;
        beat.last = index == TRAILER_BEATS - 1;
        if (beat.last) beat.data = {12'd0, 4'(job.error_bits), 16'(job.count)};
        beats.push_back(beat);
      end
      trailers_sent++;
    endfunction

    task run();
      vif.decoder_axis_tvalid = 0;
      vif.decoder_axis_tdata  = '0;
      vif.decoder_axis_tlast  = 0;
      vif.decoder_axis_tuser  = 0;
      forever begin
        bit accepted;
        @(posedge vif.clk);
        accepted = vif.decoder_axis_tvalid && vif.decoder_axis_tready;
        if (!vif.dec_rst_n) begin
          if (!idle() || open) resets_seen++;
          forget();
          driving = 0;
          #1;
          vif.decoder_axis_tvalid = 0;
          continue;
        end
        if (vif.round_axis_tvalid && vif.round_axis_tready) begin
          round_marks |= int'(vif.round_axis_tuser);
          round_beat++;
          if (vif.round_axis_tlast) begin
            take_round(round_marks);
            round_beat  = 0;
            round_marks = 0;
          end
        end
        #1;
        if (accepted) begin
          driving = 0;
          vif.decoder_axis_tvalid = 0;
        end
        while (jobs.size() > 0 && beats.size() == 0 && jobs[0].release_time <= longint'($time)) begin
          expand(jobs.pop_front());
        end
        if (!driving && beats.size() > 0) begin
          decoder_beat_t beat;
          beat = beats.pop_front();
          vif.decoder_axis_tdata = beat.data;
          vif.decoder_axis_tuser = beat.user;
          vif.decoder_axis_tlast = beat.last;
          vif.decoder_axis_tvalid = 1;
          driving = 1;
        end
      end
    endtask

  endclass

endpackage
