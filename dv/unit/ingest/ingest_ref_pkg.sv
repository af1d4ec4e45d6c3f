// Reference of ingest, written from the Interface specification (Input stream, Experiments,
// Framing errors): beats in, expected stored rounds and error counts out
package ingest_ref_pkg;
  import ufd_pkg::*;

  typedef struct {
    det_row_t   row_x;
    det_row_t   row_z;
    round_t     round;
    bit         first;
    bit         last;
    exp_flags_t flags;
    bit         made_up;
  } round_record_t;

  // The class is named for what it models, not for the package file
  // verilator lint_off DECLFILENAME
  class IngestRef;
    // verilator lint_on DECLFILENAME
    // Framing state
    int unsigned          beats_held;
    bit                   discarding;
    bit            [ 1:0] marks;
    bit            [31:0] beats           [4];

    // Experiment state
    bit                   open;
    int unsigned          next_round;
    det_row_t             previous_x;
    det_row_t             previous_z;
    exp_flags_t           flags;

    // Results
    round_record_t        expected        [$];
    int unsigned          framing_errors;
    int unsigned          sequence_errors;
    int unsigned          made_up_rounds;
    int unsigned          stored_rounds;

    function new();
      clear_counts();
      reset();
    endfunction

    function void clear_counts();
      framing_errors  = 0;
      sequence_errors = 0;
      made_up_rounds  = 0;
      stored_rounds   = 0;
    endfunction

    // Reset drops a partial round and closes the experiment without a final round
    function void reset();
      beats_held = 0;
      discarding = 0;
      marks      = 0;
      open       = 0;
      next_round = 0;
      flags      = '0;
      expected.delete();
    endfunction

    function void push(det_row_t row_x, det_row_t row_z, bit last, bit made_up,
                       exp_flags_t round_flags);
      round_record_t record;
      record.row_x   = row_x;
      record.row_z   = row_z;
      record.round   = round_t'(next_round);
      record.first   = next_round == 0;
      record.last    = last;
      record.flags   = round_flags;
      record.made_up = made_up;
      expected.push_back(record);
      next_round++;
      stored_rounds++;
    endfunction

    function void open_experiment(bit damaged);
      open          = 1;
      next_round    = 0;
      previous_x    = '0;
      previous_z    = '0;
      flags         = '0;
      flags.framing = damaged;
    endfunction

    // Made-up final round: all-zero detection events, lost final round plus its cause
    function void close_made_up(exp_flags_t cause);
      exp_flags_t closing;
      closing            = flags | cause;
      closing.lost_final = 1;
      push('0, '0, 1, 1, closing);
      made_up_rounds++;
      open = 0;
    endfunction

    // Marks of a dropped round or of a run of discarded beats
    function void dropped_marks(bit [1:0] dropped);
      exp_flags_t cause;
      cause         = '0;
      cause.framing = 1;
      if (dropped[0]) begin
        if (open) begin
          close_made_up(cause);
        end
        open_experiment(1);
      end
      if (dropped[1] && open) begin
        close_made_up(cause);
      end
    endfunction

    function void framing_error();
      framing_errors++;
      if (open) begin
        flags.framing = 1;
      end
    endfunction

    function void well_formed_round(bit [1:0] round_marks);
      det_row_t   outcome_x;
      det_row_t   outcome_z;
      exp_flags_t cause;
      outcome_x = {beats[1][27:0], beats[0]};
      outcome_z = {beats[3][27:0], beats[2]};
      if (round_marks[0]) begin
        if (open) begin
          sequence_errors++;
          cause                 = '0;
          cause.out_of_sequence = 1;
          close_made_up(cause);
        end
        open_experiment(0);
      end else if (!open) begin
        sequence_errors++;
        return;
      end
      push(outcome_x ^ previous_x, outcome_z ^ previous_z, round_marks[1], 0, flags);
      previous_x = outcome_x;
      previous_z = outcome_z;
      if (round_marks[1]) begin
        open = 0;
      end
    endfunction

    // One accepted beat
    function void beat(bit [31:0] data, bit last, bit [1:0] user);
      marks |= user;
      if (discarding) begin
        if (last) begin
          discarding = 0;
          dropped_marks(marks);
          marks = 0;
        end
        return;
      end

      beats[beats_held] = data;
      beats_held++;
      if (beats_held < 4) begin
        if (last) begin
          framing_error();
          dropped_marks(marks);
          marks      = 0;
          beats_held = 0;
        end
        return;
      end

      beats_held = 0;
      if (last) begin
        well_formed_round(marks);
      end else begin
        framing_error();
        dropped_marks(marks);
        discarding = 1;
      end
      marks = 0;
    endfunction
  endclass

endpackage
