// The round assembler turns every readout into one stabilizer round for the decoder. Outcomes
// are stored per group as they arrive, next to a mask of the qubits that arrived, and in the
// cycle after the readout's finish (or its cut) we form the round from them and from the
// experiment's previous outcomes and stabilizers. The experiment rules are applied at the start
// group, so each readout knows its marks and its pairing entries before its results end.
// Finished rounds wait in a two-slot buffer for the output stream, and a new readout is granted
// admission only while its round and its pairing entries are sure to find room. Without a decoder
// (cfg.decoder_enable clear) a finished round is dropped in its round stage and takes no slot.
module ufd_rdo_round
  import ufd_rdo_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  cfg_t                                       cfg,
           ufd_rdo_state_if.sink                       states,
           ufd_rdo_admit_if.granter                    admit,
           ufd_rdo_pair_if.source                      pairs,
           ufd_rdo_event_if.round                      events,
    output logic                    [      AXIS_W-1:0] m_axis_tdata,
    output logic                                       m_axis_tvalid,
    input  logic                                       m_axis_tready,
    output logic                                       m_axis_tlast,
    output logic                    [ROUND_USER_W-1:0] m_axis_tuser
);

  localparam int unsigned SUPPORT = 4;
  localparam qubit_t NO_QUBIT = qubit_t'(127);
  localparam int unsigned HIGH_W = STABILIZERS - AXIS_W;
  localparam int unsigned SLOT_COUNT_W = 2;
  localparam int unsigned RESERVE_W = 3;
  localparam int unsigned BEAT_INDEX_W = 2;

  // TUSER layout: bit 1 final mark, bit 0 first mark
  typedef struct packed {
    logic final_mark;
    logic first_mark;
  } marks_t;

  typedef struct packed {
    marks_t    marks;
    stab_row_t z;
    stab_row_t x;
  } round_t;

  typedef logic [MEASURE_QUBITS-1:0] measure_row_t;
  typedef logic [DATA_QUBITS-1:0] data_row_t;
  typedef logic [SLOT_COUNT_W-1:0] slot_count_t;
  typedef logic [RESERVE_W-1:0] reserve_t;
  typedef logic [BEAT_INDEX_W-1:0] beat_index_t;

  // Pairing entries a readout may push: one to close the experiment it preempts (first mark)
  // and one to close its own (data)
  function automatic reserve_t pushes_at_most(kind_e kind, logic first);
    return reserve_t'(kind == KIND_DATA) + reserve_t'(first);
  endfunction

  function automatic logic [AXIS_W-1:0] beat_of(stab_row_t x, stab_row_t z, beat_index_t beat);
    case (beat)
      2'd0:    return x[AXIS_W-1:0];
      2'd1:    return {{(AXIS_W - HIGH_W) {1'b0}}, x[STABILIZERS-1:AXIS_W]};
      2'd2:    return z[AXIS_W-1:0];
      default: return {{(AXIS_W - HIGH_W) {1'b0}}, z[STABILIZERS-1:AXIS_W]};
    endcase
  endfunction

  // Readout being received
  logic                          receiving;
  kind_e                         readout_kind;
  marks_t                        readout_marks;
  logic                          readout_fresh;
  reserve_t                      readout_reserve;
  data_row_t                     outcomes;
  data_row_t                     arrived;

  // Experiment
  logic                          exp_open;
  logic                          exp_trusted;
  basis_e                        exp_basis;
  reset_mode_e                   exp_mode;
  round_count_t                  exp_rounds;
  measure_row_t                  previous_outcomes;
  measure_row_t                  previous_stabilizers;

  // Round stage
  logic                          build_valid;
  logic                          build_damaged;
  logic                          build_kept;

  // Buffer and output
  round_t                        slots                [ROUND_BUFFER_DEPTH];
  logic                          write_ptr;
  logic                          read_ptr;
  slot_count_t                   slot_count;
  beat_index_t                   out_beat;

  // Admission
  slot_count_t                   admitted;
  reserve_t                      reserved;

  logic                          beat_readout;
  logic                          beat_start;
  logic                          beat_group;
  logic                          beat_finish;
  logic                          cut_ends;
  logic                          readout_end;
  logic                          opens;
  logic                          preempts;
  data_row_t                     group_write;
  data_row_t                     group_outcomes;

  measure_row_t                  base_outcomes;
  measure_row_t                  base_stabilizers;
  measure_row_t                  measure_stabilizers;
  measure_row_t                  measure_outcomes;
  stab_row_t                     x_parity;
  stab_row_t                     z_parity;
  stab_row_t                     x_missing;
  stab_row_t                     z_missing;
  stab_row_t                     final_x;
  stab_row_t                     final_z;
  logic                          raw_parity;
  round_t                        built;
  logic                          final_push;
  reserve_t                      release_count;

  logic                          round_done;
  round_t                        show_round;
  beat_index_t                   show_beat;
  logic                          show_valid;

  reserve_t                      reserve_taken;
  reserve_t                      reserve_returned;
  logic                          need_pairs;
  logic                          room;
  logic                          pairs_room;
  logic         [PAIR_LEVEL_W:0] pairs_needed;

  logic                          unused_request;
  logic                          unused_cfg;
  logic                          unused_lanes;

  assign unused_request = admit.request;
  assign unused_cfg     = ^{cfg.feedback_enable, cfg.codewords};
  assign unused_lanes   = ^{states.feedback_en, states.results};

  // Beat classes
  // The receiver sends no group outside a readout, and we drop one if it comes
  assign beat_readout   = states.valid && !states.stray && !states.cut;
  assign beat_start     = beat_readout && states.start;
  assign beat_group     = beat_readout && (states.start || receiving);
  assign beat_finish    = beat_group && states.finish;
  assign cut_ends       = states.valid && states.cut && receiving;
  assign readout_end    = beat_finish || cut_ends;

  // Experiment rules at the start group
  assign opens          = states.first || !exp_open;
  assign preempts       = states.first && exp_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      receiving <= 1'b0;
    end else if (beat_start) begin
      receiving <= !states.finish;
    end else if (readout_end) begin
      receiving <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_start) begin
      readout_kind             <= states.kind;
      readout_marks.first_mark <= opens;
      readout_marks.final_mark <= states.kind == KIND_DATA;
      readout_fresh            <= opens;
      readout_reserve          <= pushes_at_most(states.kind, states.first) - reserve_t'(preempts);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exp_open    <= 1'b0;
      exp_trusted <= 1'b0;
      exp_basis   <= BASIS_X;
      exp_mode    <= MODE_RESET;
      exp_rounds  <= '0;
    end else if (beat_start) begin
      exp_open <= !(states.finish && states.kind == KIND_DATA);
      if (opens) begin
        exp_trusted <= states.first;
        exp_basis   <= cfg.next_basis;
        exp_mode    <= cfg.next_mode;
        exp_rounds  <= round_count_t'(1);
      end else begin
        exp_rounds <= exp_rounds + 1'b1;
      end
    end else if (readout_end && readout_kind == KIND_DATA) begin
      exp_open <= 1'b0;
    end
  end

  // Outcome store
  // Group g writes qubits 4g to 4g+3 from lanes 0 to count-1, and the start group clears the
  // mask of the previous readout
  always_comb begin
    for (int unsigned q = 0; q < DATA_QUBITS; q++) begin
      group_write[q] = beat_group && states.group == group_t'(q / LANES)
          && states.count > COUNT_W'(q % LANES);
      group_outcomes[q] = outcome_of(states.states[q%LANES], cfg.leak_value);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < DATA_QUBITS; q++) begin
      if (group_write[q]) begin
        outcomes[q] <= group_outcomes[q];
      end
      if (beat_start) begin
        arrived[q] <= group_write[q];
      end else if (group_write[q]) begin
        arrived[q] <= 1'b1;
      end
    end
  end

  // Round stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      build_valid <= 1'b0;
    end else begin
      build_valid <= readout_end;
    end
  end

  always_ff @(posedge clk) begin
    if (readout_end) begin
      build_damaged <= cut_ends || states.damaged;
    end
  end

  assign build_kept = build_valid && cfg.decoder_enable;

  // The round stage reads the readout and experiment registers in the cycle after the finish.
  // The next readout's start group can arrive in that same cycle, but its writes land only at
  // the end of it. An experiment it opens starts from zero through readout_fresh rather than
  // by clearing the previous rows, which the round stage is still updating.
  assign base_outcomes    = readout_fresh ? '0 : previous_outcomes;
  assign base_stabilizers = readout_fresh ? '0 : previous_stabilizers;

  // Measure readout
  always_comb begin
    for (int unsigned m = 0; m < MEASURE_QUBITS; m++) begin
      if (arrived[m]) begin
        measure_outcomes[m] = outcomes[m];
        measure_stabilizers[m] = exp_mode == MODE_NO_RESET ? outcomes[m] ^ base_outcomes[m]
            : outcomes[m];
      end else begin
        measure_outcomes[m]    = exp_mode == MODE_NO_RESET ? base_outcomes[m] ^ base_stabilizers[m]
            : base_outcomes[m];
        measure_stabilizers[m] = base_stabilizers[m];
      end
    end
  end

  // Data readout
  always_comb begin
    for (int unsigned s = 0; s < STABILIZERS; s++) begin
      x_parity[s]  = 1'b0;
      z_parity[s]  = 1'b0;
      x_missing[s] = 1'b0;
      z_missing[s] = 1'b0;
      for (int unsigned c = 0; c < SUPPORT; c++) begin
        if (ufd_graph_pkg::QUBIT_X[s][c] != NO_QUBIT) begin
          x_parity[s]  = x_parity[s] ^ outcomes[ufd_graph_pkg::QUBIT_X[s][c]];
          x_missing[s] = x_missing[s] || !arrived[ufd_graph_pkg::QUBIT_X[s][c]];
        end
        if (ufd_graph_pkg::QUBIT_Z[s][c] != NO_QUBIT) begin
          z_parity[s]  = z_parity[s] ^ outcomes[ufd_graph_pkg::QUBIT_Z[s][c]];
          z_missing[s] = z_missing[s] || !arrived[ufd_graph_pkg::QUBIT_Z[s][c]];
        end
      end
    end
  end

  always_comb begin
    final_x = base_stabilizers[STABILIZERS-1:0];
    final_z = base_stabilizers[MEASURE_QUBITS-1:STABILIZERS];
    if (exp_basis == BASIS_X) begin
      final_x = (x_missing & final_x) | (~x_missing & x_parity);
      raw_parity = ^(outcomes & ufd_graph_pkg::LOGICAL_X);
    end else begin
      final_z = (z_missing & final_z) | (~z_missing & z_parity);
      raw_parity = ^(outcomes & ufd_graph_pkg::LOGICAL_Z);
    end
  end

  always_comb begin
    built.marks = readout_marks;
    if (readout_kind == KIND_DATA) begin
      built.x = final_x;
      built.z = final_z;
    end else begin
      built.x = measure_stabilizers[STABILIZERS-1:0];
      built.z = measure_stabilizers[MEASURE_QUBITS-1:STABILIZERS];
    end
  end

  always_ff @(posedge clk) begin
    if (build_valid) begin
      previous_stabilizers <= {built.z, built.x};
      if (readout_kind == KIND_MEASURE) begin
        previous_outcomes <= measure_outcomes;
      end
    end
  end

  // Pairing entries
  // A preempted experiment is closed at the start group and the data readout's own experiment
  // in the round stage. The two never meet in one cycle because a data readout leaves no
  // experiment open for the next readout to preempt. An experiment opened without the first
  // mark never gets a raw parity, because its first round had no known previous outcomes.
  assign final_push    = build_valid && readout_kind == KIND_DATA;
  assign release_count = readout_reserve - reserve_t'(final_push);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pairs.push  <= 1'b0;
      pairs.entry <= '0;
    end else begin
      pairs.push <= (beat_start && preempts) || final_push;
      if (beat_start && preempts) begin
        pairs.entry.basis      <= exp_basis;
        pairs.entry.has_parity <= 1'b0;
        pairs.entry.parity     <= 1'b0;
        pairs.entry.rounds     <= exp_rounds + 1'b1;
      end else if (final_push) begin
        pairs.entry.basis      <= exp_basis;
        pairs.entry.has_parity <= exp_trusted && !build_damaged;
        pairs.entry.parity     <= exp_trusted && !build_damaged && raw_parity;
        pairs.entry.rounds     <= exp_rounds;
      end
    end
  end

  // Round buffer
  always_ff @(posedge clk) begin
    if (build_kept) begin
      slots[write_ptr] <= built;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= 1'b0;
      read_ptr  <= 1'b0;
    end else begin
      if (build_kept) begin
        write_ptr <= !write_ptr;
      end
      if (round_done) begin
        read_ptr <= !read_ptr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_count <= '0;
    end else begin
      slot_count <= slot_count + slot_count_t'(build_kept) - slot_count_t'(round_done);
    end
  end

  // Output beats
  // The head slot stays taken until its last beat is accepted. A round built while the output
  // is idle goes to the output flops in the same cycle as into its slot, so its first beat is
  // presented two cycles after the finish group. Rounds already buffered when the decoder is
  // disabled still go out, so a presented beat is never withdrawn.
  assign round_done = m_axis_tvalid && m_axis_tready && m_axis_tlast;

  always_comb begin
    show_round = slots[read_ptr];
    show_beat  = out_beat + 1'b1;
    show_valid = 1'b1;
    if (!m_axis_tvalid || round_done) begin
      show_beat = '0;
      if (round_done && slot_count == slot_count_t'(ROUND_BUFFER_DEPTH)) begin
        show_round = slots[!read_ptr];
      end else begin
        show_round = built;
        show_valid = build_kept;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tdata  <= '0;
      m_axis_tlast  <= 1'b0;
      m_axis_tuser  <= '0;
      out_beat      <= '0;
    end else if (!m_axis_tvalid || m_axis_tready) begin
      m_axis_tvalid <= show_valid;
      m_axis_tdata  <= beat_of(show_round.x, show_round.z, show_beat);
      m_axis_tlast  <= show_beat == beat_index_t'(ROUND_BEATS - 1);
      m_axis_tuser  <= show_round.marks;
      out_beat      <= show_beat;
    end
  end

  // Admission
  assign reserve_taken = admit.take ? pushes_at_most(admit.kind, admit.first) : '0;
  assign reserve_returned = reserve_t'(pairs.push) + (build_valid ? release_count : '0);

  // Readouts admitted but not yet in the buffer hold a slot each, and pairing entries that
  // admitted readouts may still push are held back from the free count. A readout returns what
  // it reserved beyond its own pushes in its round stage, and each push returns one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admitted <= '0;
      reserved <= '0;
    end else begin
      admitted <= admitted + slot_count_t'(admit.take) - slot_count_t'(build_valid);
      reserved <= reserved + reserve_taken - reserve_returned;
    end
  end

  assign need_pairs = admit.first || admit.kind == KIND_DATA;
  assign room = {1'b0, slot_count} + {1'b0, admitted} < (SLOT_COUNT_W + 1)'(ROUND_BUFFER_DEPTH);
  assign pairs_needed = (PAIR_LEVEL_W + 1)'(reserved) + (PAIR_LEVEL_W + 1)'(2'd2);
  assign pairs_room = (PAIR_LEVEL_W + 1)'(pairs.free) >= pairs_needed;
  assign admit.grant = room && (!need_pairs || pairs_room);

  // Events and status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.framing        <= 1'b0;
      events.sequence_error <= 1'b0;
    end else begin
      events.framing <= (states.valid && (states.stray || states.cut))
          || (beat_finish && states.damaged);
      events.sequence_error <= beat_start && states.first == exp_open;
    end
  end

  assign events.experiment_open  = exp_open;
  assign events.experiment_basis = exp_basis;
  assign events.experiment_mode  = exp_mode;
  assign events.receiving        = receiving;
  assign events.rounds_buffered  = slot_count;

endmodule
