// Applied fusions from the forest to the peel unit, with both sides' state before the union
interface ufd_union_if;
  import ufd_pkg::*;

  logic      valid;
  logic      ready;
  edge_ref_t fusion;
  logic      near_parity;
  logic      near_boundary;
  logic      far_parity;
  logic      far_boundary;

  modport source(output valid, output fusion, output near_parity, output near_boundary,
                 output far_parity, output far_boundary, input ready);
  modport sink(input valid, input fusion, input near_parity, input near_boundary,
               input far_parity, input far_boundary, output ready);
  modport monitor(input valid, input ready, input fusion, input near_parity, input near_boundary,
                  input far_parity, input far_boundary);
endinterface
