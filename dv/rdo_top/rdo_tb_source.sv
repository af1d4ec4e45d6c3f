// Results stream source on fe_clk, fed with readouts from the model's signal generator
package rdo_tb_source_pkg;
  import ufd_rdo_pkg::*;
  import rdo_tb_pkg::*;

  typedef struct {
    bit [63:0] data;
    bit        last;
    bit [2:0]  user;
  } result_beat_t;

  // How a readout is sent: cut early, without TLAST, or stopped for the next start beat
  typedef struct {
    int early_last;
    bit missing_last;
    int stop_after;
    int force_state;
  } readout_shape_t;

  class rdo_source;
    virtual rdo_tb_if vif;
    result_beat_t     beats         [$];
    int               gap_percent;
    int               gap_max;
    bit               count_stalls;
    longint           stall_cycles;
    longint           beats_sent;
    longint           readouts_sent;
    longint           results_sent;
    longint           leaked_sent;
    bit               driving;
    bit               paused;
    int               gap_left;

    function new(virtual rdo_tb_if vif);
      this.vif = vif;
      gap_percent = 0;
      gap_max = 1;
      count_stalls = 0;
      stall_cycles = 0;
      beats_sent = 0;
      readouts_sent = 0;
      results_sent = 0;
      leaked_sent = 0;
      driving = 0;
      paused = 0;
      gap_left = 0;
    endfunction

    static function readout_shape_t whole();
      readout_shape_t shape;
      shape.early_last   = -1;
      shape.missing_last = 0;
      shape.stop_after   = -1;
      shape.force_state  = -1;
      return shape;
    endfunction

    function bit idle();
      return beats.size() == 0 && !driving;
    endfunction

    function bit [31:0] result_word(int kind, int qubit, int force_state);
      int state;
      int i;
      int q;
      state = force_state >= 0 ? force_state : rdo_gen_state();
      if (state == int'(STATE_LEAKED)) leaked_sent++;
      rdo_gen_result(kind, qubit, state, i, q);
      results_sent++;
      return {16'(q), 16'(i)};
    endfunction

    // Queues one readout; returns the number of beats queued
    function int push_readout(int kind, bit first, readout_shape_t shape);
      int count;
      count = beats_of(kind);
      if (shape.early_last >= 0 && shape.early_last < count) count = shape.early_last + 1;
      if (shape.stop_after >= 0 && shape.stop_after < count) count = shape.stop_after + 1;
      for (int beat = 0; beat < count; beat++) begin
        result_beat_t item;
        int qubit;
        qubit = 2 * beat;
        item.data[31:0] = result_word(kind, qubit, shape.force_state);
        item.data[63:32] = qubit + 1 < qubits_of(kind) ?
            result_word(kind, qubit + 1, shape.force_state) : 32'($urandom);
        item.user = beat == 0 ? {first, 1'(kind), 1'b1} : 3'($urandom) & 3'b110;
        item.last = 0;
        if (beat == count - 1 && shape.stop_after < 0) begin
          item.last = shape.early_last >= 0 || !shape.missing_last;
        end
        beats.push_back(item);
      end
      readouts_sent++;
      return count;
    endfunction

    function void push_stray(int count);
      for (int beat = 0; beat < count; beat++) begin
        result_beat_t item;
        item.data = {$urandom, $urandom};
        item.user = 3'($urandom) & 3'b110;
        item.last = 1'($urandom);
        beats.push_back(item);
      end
    endfunction

    function void drop_queue();
      beats.delete();
    endfunction

    // The source shares fe_rst_n, so in that reset it may take TVALID low and forget its beat
    function void withdraw();
      beats.delete();
      driving = 0;
      gap_left = 0;
      vif.result_axis_tvalid = 0;
    endfunction

    function bit holds_start();
      return driving && vif.result_axis_tuser[RX_USER_START];
    endfunction

    task run();
      vif.result_axis_tvalid = 0;
      vif.result_axis_tdata  = '0;
      vif.result_axis_tlast  = 0;
      vif.result_axis_tuser  = '0;
      forever begin
        bit accepted;
        @(posedge vif.fe_clk);
        accepted = vif.result_axis_tvalid && vif.result_axis_tready;
        if (vif.result_axis_tvalid && !vif.result_axis_tready && count_stalls) stall_cycles++;
        #1;
        if (accepted) begin
          beats_sent++;
          driving = 0;
          vif.result_axis_tvalid = 0;
        end
        if (!driving && beats.size() > 0 && !paused) begin
          if (gap_left == 0 && gap_percent > 0 && chance(gap_percent))
            gap_left = urange(1, gap_max);
          if (gap_left > 0) gap_left--;
          else begin
            result_beat_t item;
            item = beats.pop_front();
            vif.result_axis_tdata = item.data;
            vif.result_axis_tlast = item.last;
            vif.result_axis_tuser = item.user;
            vif.result_axis_tvalid = 1;
            driving = 1;
          end
        end
        if (!driving) begin
          vif.result_axis_tdata = {$urandom, $urandom};
          vif.result_axis_tlast = 1'($urandom);
          vif.result_axis_tuser = 3'($urandom);
        end
      end
    endtask

  endclass

endpackage
