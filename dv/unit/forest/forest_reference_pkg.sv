// Reference clusters for the forest testbench
package forest_reference_pkg;
  import ufd_pkg::*;

  localparam int TABLE_SIZE = VERTEX_TABLE_DEPTH;
  localparam int BOUNDARY = 1408;

  typedef struct {
    logic      drop;
    edge_ref_t fusion;
    logic      near_parity;
    logic      near_boundary;
    logic      far_parity;
    logic      far_boundary;
  } fusion_result_t;

  typedef struct {
    int   root;
    logic parity;
    logic boundary;
  } find_result_t;

  // Quick-find sets labelled by the root that union by rank predicts. Ranks follow the rule of
  // the decoding specification (higher rank wins, a tie goes to the far end's root and raises
  // its rank), and attaches join a set without touching its rank.
  class reference_forest;
    int     root_of    [TABLE_SIZE];
    int     rank_of    [TABLE_SIZE];
    logic   parity_of  [TABLE_SIZE];
    logic   boundary_of[TABLE_SIZE];
    int     active;
    int     members    [         $];
    basis_e basis;
    int     layers;
    logic   open_top;

    function new();
      start(BASIS_X, 22, 1'b0);
    endfunction

    function void start(basis_e start_basis, int start_layers, logic start_open_top);
      basis = start_basis;
      layers = start_layers;
      open_top = start_open_top;
      foreach (root_of[i]) begin
        root_of[i] = -1;
      end
      root_of[BOUNDARY] = BOUNDARY;
      rank_of[BOUNDARY] = 0;
      parity_of[BOUNDARY] = 1'b0;
      boundary_of[BOUNDARY] = 1'b1;
      active = 0;
      members.delete();
    endfunction

    function logic in_cluster(int vertex);
      return root_of[vertex] >= 0;
    endfunction

    function logic inside_window(int vertex);
      return (vertex / 64 < layers) && (vertex % 64 < DETECTORS);
    endfunction

    function void seed(int vertex);
      root_of[vertex] = vertex;
      rank_of[vertex] = 0;
      parity_of[vertex] = 1'b1;
      boundary_of[vertex] = 1'b0;
      active++;
      members.push_back(vertex);
    endfunction

    function void attach(int vertex, int root);
      root_of[vertex] = root;
      members.push_back(vertex);
    endfunction

    function find_result_t find(int vertex);
      find_result_t result;
      result.root = root_of[vertex];
      result.parity = parity_of[root_of[vertex]];
      result.boundary = boundary_of[root_of[vertex]];
      return result;
    endfunction

    function logic edge_usable(int vertex, dir_e dir);
      return edge_exists(basis, vertex_t'(vertex), dir, LAYER_COUNT_W'(layers), open_top);
    endfunction

    function int far_end(int vertex, dir_e dir);
      return int'(edge_far_end(basis, vertex_t'(vertex), dir, LAYER_COUNT_W'(layers)));
    endfunction

    function logic is_active(int root);
      return parity_of[root] && !boundary_of[root];
    endfunction

    function fusion_result_t apply(edge_ref_t fusion);
      fusion_result_t result;
      int near_root;
      int far_root;
      int winner;
      int loser;
      near_root = root_of[int'(fusion.vertex)];
      far_root = root_of[far_end(int'(fusion.vertex), fusion.dir)];
      result.fusion = fusion;
      result.drop = near_root == far_root;
      result.near_parity = parity_of[near_root];
      result.near_boundary = boundary_of[near_root];
      result.far_parity = parity_of[far_root];
      result.far_boundary = boundary_of[far_root];
      if (result.drop) begin
        return result;
      end
      active -= int'(is_active(near_root)) + int'(is_active(far_root));
      if (rank_of[far_root] >= rank_of[near_root]) begin
        winner = far_root;
        loser  = near_root;
      end else begin
        winner = near_root;
        loser  = far_root;
      end
      if (rank_of[far_root] == rank_of[near_root]) begin
        rank_of[winner]++;
      end
      parity_of[winner]   = parity_of[near_root] ^ parity_of[far_root];
      boundary_of[winner] = boundary_of[near_root] || boundary_of[far_root];
      foreach (root_of[i]) begin
        if (root_of[i] == loser) begin
          root_of[i] = winner;
        end
      end
      active += int'(is_active(winner));
      return result;
    endfunction

  endclass

endpackage
