// Finished windows into the output unit, and frame updates of each finished basis
interface ufd_handoff_if;
  import ufd_pkg::*;

  logic                     valid;
  logic                     ready;
  round_t                   first_round;
  logic [LAYER_COUNT_W-1:0] rounds;
  logic                     last;
  logic                     abort_x;
  logic                     abort_z;
  exp_flags_t               flags;
  flip_row_t                flips_x;
  flip_row_t                flips_z;

  logic                     frame_valid;
  basis_e                   frame_basis;
  frame_t                   frame_delta;
  logic                     frame_clear;
  logic                     trailer_busy;

  modport scheduler(output valid, output first_round, output rounds, output last, output abort_x,
                    output abort_z, output flags, input ready, input trailer_busy);
  modport commit(output flips_x, output flips_z, output frame_valid, output frame_basis,
                 output frame_delta, output frame_clear);
  modport output_unit(input valid, input first_round, input rounds, input last, input abort_x,
                      input abort_z, input flags, input flips_x, input flips_z, input frame_valid,
                      input frame_basis, input frame_delta, input frame_clear, output ready,
                      output trailer_busy);
  modport monitor(input valid, input ready, input first_round, input rounds, input last,
                  input abort_x, input abort_z, input flags, input flips_x, input flips_z,
                  input frame_valid, input frame_basis, input frame_delta, input frame_clear,
                  input trailer_busy);
endinterface
