// New cluster vertices from the extractor; a transfer needs both the forest and the peel unit ready
interface ufd_seed_if;
  import ufd_pkg::*;

  logic    valid;
  vertex_t vertex;
  logic    forest_ready;
  logic    peel_ready;
  logic    fire;

  assign fire = valid && forest_ready && peel_ready;

  modport source(output valid, output vertex, input forest_ready, input peel_ready, input fire);
  modport forest(input valid, input vertex, input fire, output forest_ready);
  modport peel(input valid, input vertex, input fire, output peel_ready);
  modport monitor(input valid, input vertex, input fire);
endinterface
