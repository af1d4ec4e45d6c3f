// Events and status for the register block, each group driven by its own unit
interface ufd_rdo_event_if;
  import ufd_rdo_pkg::*;

  // Discriminator
  logic                                        readout;
  logic                                        stall;
  logic        [      STATES-1:0][COUNT_W-1:0] results;

  // Feedback
  logic        [     COUNT_W-1:0]              codewords;

  // Round assembler
  logic                                        framing;
  logic                                        sequence_error;
  logic                                        experiment_open;
  basis_e                                      experiment_basis;
  reset_mode_e                                 experiment_mode;
  logic                                        receiving;
  logic        [             1:0]              rounds_buffered;

  // Logical unit
  logic                                        pairing;
  logic                                        decoder_error;
  logic                                        logical_valid;
  logical_t                                    logical;
  logic        [PAIR_LEVEL_W-1:0]              pairs_owed;

  modport disc(output readout, output stall, output results);
  modport feedback(output codewords);
  modport round(
      output framing,
      output sequence_error,
      output experiment_open,
      output experiment_basis,
      output experiment_mode,
      output receiving,
      output rounds_buffered
  );
  modport logical_unit(
      output pairing,
      output decoder_error,
      output logical_valid,
      output logical,
      output pairs_owed
  );
  modport regs(
      input readout,
      input stall,
      input results,
      input codewords,
      input framing,
      input sequence_error,
      input experiment_open,
      input experiment_basis,
      input experiment_mode,
      input receiving,
      input rounds_buffered,
      input pairing,
      input decoder_error,
      input logical_valid,
      input logical,
      input pairs_owed
  );
endinterface
