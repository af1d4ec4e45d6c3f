// Correction edges from the peel unit, one per cycle at most, always accepted
interface ufd_toggle_if;
  import ufd_pkg::*;

  logic      valid;
  edge_ref_t edge_ref;

  modport source(output valid, output edge_ref);
  modport sink(input valid, input edge_ref);
  modport monitor(input valid, input edge_ref);
endinterface
