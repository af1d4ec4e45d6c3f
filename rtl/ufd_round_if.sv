// Detection-event rounds from ingest into the window store, watched by the scheduler
interface ufd_round_if;
  import ufd_pkg::*;

  logic       valid;
  logic       ready;
  det_row_t   row_x;
  det_row_t   row_z;
  round_t     round;
  logic       first;
  logic       last;
  exp_flags_t flags;
  slot_t      slot;

  modport source(output valid, output row_x, output row_z, output round, output first,
                 output last, output flags, input ready);
  modport sink(input valid, input row_x, input row_z, input round, input first, input last,
               input flags, output ready, output slot);
  modport monitor(input valid, input ready, input row_x, input row_z, input round, input first,
                  input last, input flags, input slot);
endinterface
