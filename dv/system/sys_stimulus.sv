// Experiments drawn from the decoder's noise model and turned into readout signals
package sys_stimulus_pkg;
  import ufd_rdo_pkg::*;
  import sys_tb_pkg::*;

  localparam int LATTICE_SIDE = 11;

  // Qubits whose outcomes the raw parity of a basis takes
  function automatic bit on_logical_support(int basis, int qubit);
    return basis == int'(BASIS_X) ? qubit % LATTICE_SIDE == 0 : qubit < LATTICE_SIDE;
  endfunction

  // A data pattern with no syndrome in the basis and odd weight on its logical support. We add
  // it to the data errors to prepare logical value 1, so that the outcome is not always 0.
  function automatic bit on_logical_codeword(int basis, int qubit);
    return basis == int'(BASIS_X) ? qubit < LATTICE_SIDE : qubit % LATTICE_SIDE == 0;
  endfunction

  class sys_experiment;
    int                              id;
    int                              rounds;
    int                              basis;
    int                              mode;
    bit                              logical_value;
    int                              noise_seed;
    real                             p;
    real                             q;
    int                              leak_value;
    bit                              clean;
    bit                              after_reset;

    sys_readout                      readouts         [$];
    bit         [             127:0] final_beats;
    bit                              noise_logical;
    bit                              raw_read;
    int                              data_misreads;
    int                              measure_misreads;
    int                              leaked;

    // Outcomes as sent and as the discriminator reads them, for the round that follows
    bit         [MEASURE_QUBITS-1:0] sent_outcome;
    bit         [MEASURE_QUBITS-1:0] read_outcome;
    bit         [MEASURE_QUBITS-1:0] read_stabilizer;

    function new(int id, int rounds, int basis, int mode, real p, real q, int leak_value);
      this.id = id;
      this.rounds = rounds;
      this.basis = basis;
      this.mode = mode;
      this.p = p;
      this.q = q;
      this.leak_value = leak_value;
      logical_value = 1'($urandom);
      noise_seed = int'($urandom);
      raw_read = 0;
      data_misreads = 0;
      measure_misreads = 0;
      leaked = 0;
      clean = 1;
      after_reset = 0;
    endfunction

    function int draw_state(bit outcome);
      if (rdo_gen_state() == int'(STATE_LEAKED)) begin
        leaked++;
        return int'(STATE_LEAKED);
      end
      return int'(outcome);
    endfunction

    // Signal of one result and the outcome the discriminator will give it
    function bit draw_result(sys_readout readout, int qubit, bit outcome);
      int i;
      int q;
      int state;
      state = draw_state(outcome);
      rdo_gen_result(readout.kind, qubit, state, i, q);
      readout.i_value[qubit] = i;
      readout.q_value[qubit] = q;
      state = rdo_model_state(readout.kind, qubit, i, q);
      if (state < 0) sys_log::fail($sformatf("no calibration entry for qubit %0d", qubit));
      return state == int'(STATE_LEAKED) ? 1'(leak_value) : state == int'(STATE_1);
    endfunction

    function void build();
      ufd_noise_experiment(noise_seed, rounds, p, q);
      readouts.delete();
      sent_outcome = '0;
      read_outcome = '0;
      read_stabilizer = '0;
      for (int round = 0; round < rounds - 1; round++) build_measure(round);
      build_data();
    endfunction

    function void build_measure(int round);
      sys_readout readout = new(id, round, int'(KIND_MEASURE), round == 0);
      bit [127:0] noise_beats;
      bit [59:0] rows[2];
      bit [MEASURE_QUBITS-1:0] read_now;

      ufd_noise_round(round, noise_beats);
      rows[0] = row_of(noise_beats, int'(BASIS_X));
      rows[1] = row_of(noise_beats, int'(BASIS_Z));
      for (int qubit = 0; qubit < MEASURE_QUBITS; qubit++) begin
        bit stabilizer = rows[qubit/STABILIZERS][qubit%STABILIZERS];
        bit outcome = mode == int'(MODE_NO_RESET) ? stabilizer ^ sent_outcome[qubit] : stabilizer;
        sent_outcome[qubit] = outcome;
        read_now[qubit] = draw_result(readout, qubit, outcome);
        if (read_now[qubit] != outcome) readout.misreads++;
      end

      read_stabilizer = mode == int'(MODE_NO_RESET) ? read_now ^ read_outcome : read_now;
      read_outcome = read_now;
      readout.independent = 1;
      readout.expected_beats = pack_round(read_stabilizer[59:0], read_stabilizer[119:60]);
      measure_misreads += readout.misreads;
      readouts.push_back(readout);
    endfunction

    // Data outcomes are the accumulated errors of the basis, plus the codeword for value 1
    function void build_data();
      sys_readout readout = new(id, rounds - 1, int'(KIND_DATA), rounds == 1);
      byte unsigned errors[DATA_QUBITS];
      bit [59:0] rows[2];

      ufd_noise_errors(basis, errors);
      ufd_noise_round(rounds - 1, final_beats);
      noise_logical = 1'(ufd_noise_logical(basis));
      for (int qubit = 0; qubit < DATA_QUBITS; qubit++) begin
        bit outcome = errors[qubit][0] ^ (logical_value & on_logical_codeword(basis, qubit));
        bit read = draw_result(readout, qubit, outcome);
        if (read != outcome) readout.misreads++;
        if (on_logical_support(basis, qubit)) raw_read ^= read;
      end
      data_misreads = readout.misreads;

      // Without misreads the raw parity is the noise's logical parity plus the prepared value
      if (data_misreads == 0) begin
        sys_log::check(raw_read == (noise_logical ^ logical_value), $sformatf(
                       "%s: data outcomes give raw parity %0d", describe(), raw_read));
      end

      // The measured basis takes the perfect final round, the other repeats its last outcomes
      rows[0] = read_stabilizer[59:0];
      rows[1] = read_stabilizer[119:60];
      rows[basis] = row_of(final_beats, basis);
      readout.independent = readout.misreads == 0;
      readout.expected_beats = pack_round(rows[0], rows[1]);
      readouts.push_back(readout);
    endfunction

    // A cut leaves the later rounds to the model alone
    function void after_cut(int round);
      foreach (readouts[index]) begin
        if (readouts[index].round > round) readouts[index].independent = 0;
      end
    endfunction

    function string describe();
      return $sformatf(
          "experiment %0d: %0d rounds, basis %0d, mode %0d, value %0d",
          id,
          rounds,
          basis,
          mode,
          logical_value
      );
    endfunction
  endclass

endpackage
