// A fresh vertex joining a cluster; the forest stores its root, the peel unit its tree direction
interface ufd_attach_if;
  import ufd_pkg::*;

  logic    valid;
  vertex_t vertex;
  vertex_t root;
  dir_e    tree_dir;
  logic    forest_ready;
  logic    peel_ready;
  logic    fire;

  assign fire = valid && forest_ready && peel_ready;

  modport source(output valid, output vertex, output root, output tree_dir, input forest_ready,
                 input peel_ready, input fire);
  modport forest(input valid, input vertex, input root, input fire, output forest_ready);
  modport peel(input valid, input vertex, input tree_dir, input fire, output peel_ready);
  modport monitor(input valid, input vertex, input root, input tree_dir, input fire);
endinterface
