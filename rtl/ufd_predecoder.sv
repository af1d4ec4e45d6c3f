// Predecoder of one basis decode, fed one defect row per step in layer order.
// We hold five layers in flight (t-2 to t+2) and, one step ahead of the match rules, register
// which vertices see exactly one defect at distance 1. The second stage applies the pair and
// boundary rules to layer t and presents its status row and match names for the parent to register.
module ufd_predecoder
  import ufd_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  basis_e                          basis,
    input  logic        [LAYER_COUNT_W-1:0] layers,
    input  logic                            open_top,
    input  cfg_t                            cfg,
    input  logic                            clear,
    input  logic                            advance,
    input  det_row_t                        row_in,
    output logic                            wants_row,
    output logic                            finished,
    output logic                            result_valid,
    output layer_t                          result_layer,
    output det_row_t                        result_defects,
    output status_row_t                     result_status,
    output dir_e        [    DETECTORS-1:0] result_names
);

  // The result of a step belongs to the layer three rows behind the one entering
  localparam int unsigned RESULT_LAG = 3;
  localparam int unsigned STEP_COUNT_W = LAYER_COUNT_W + 1;
  localparam int unsigned EDGE_DIRS = 6;

  typedef logic [EDGE_DIRS:1] dir_mask_t;

  // One-hot mask of a spatial neighbor, empty for the boundary and missing edges
  function automatic det_row_t neighbor_mask(basis_e graph, det_t det, dir_e dir);
    det_t near;
    near = spatial_neighbor(graph, det, dir);
    return (near < det_t'(DETECTORS)) ? det_row_t'(1) << near : '0;
  endfunction

  function automatic logic near_bit(det_row_t row, basis_e graph, det_row_t mask_x,
                                    det_row_t mask_z);
    return (row & ((graph == BASIS_Z) ? mask_z : mask_x)) != '0;
  endfunction

  function automatic dir_e lowest_boundary_dir(basis_e graph, det_t det);
    dir_e dir;
    dir = DIR_NONE;
    for (int corner = 3; corner >= 0; corner--) begin
      if (spatial_neighbor(graph, det, dir_e'(corner + 1)) == ufd_graph_pkg::GRAPH_BOUNDARY) begin
        dir = dir_e'(corner + 1);
      end
    end
    return dir;
  endfunction

  function automatic logic exactly_one(dir_mask_t bits);
    return (bits != '0) && ((bits & (bits - 1'b1)) == '0);
  endfunction

  function automatic dir_e lowest_dir(dir_mask_t bits);
    dir_e dir;
    dir = DIR_NONE;
    for (int code = EDGE_DIRS; code >= 1; code--) begin
      if (bits[code]) begin
        dir = dir_e'(code);
      end
    end
    return dir;
  endfunction

  // Step count and window position
  logic     [STEP_COUNT_W-1:0] steps;
  logic     [STEP_COUNT_W-1:0] layer_count;
  logic                        top_layer;
  det_row_t                    row_entering;

  assign layer_count  = STEP_COUNT_W'(layers);
  assign wants_row    = steps < layer_count;
  assign finished     = steps >= layer_count + STEP_COUNT_W'(RESULT_LAG);
  assign result_valid = (steps >= STEP_COUNT_W'(RESULT_LAG)) && !finished;
  assign result_layer = layer_t'(steps - STEP_COUNT_W'(RESULT_LAG));
  assign top_layer    = steps == layer_count + STEP_COUNT_W'(RESULT_LAG - 1);
  assign row_entering = wants_row ? row_in : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      steps <= '0;
    end else if (advance && !finished) begin
      steps <= steps + 1'b1;
    end
  end

  // Defect rows and single-neighbor rows in flight
  det_row_t above2;
  det_row_t above1;
  det_row_t center;
  det_row_t below1;
  det_row_t below2;
  det_row_t single_above;
  det_row_t single_center;
  det_row_t single_below;
  det_row_t single_next;

  // Rows outside the window stay zero, which is all the window edges need
  always_ff @(posedge clk) begin
    if (clear) begin
      above2        <= '0;
      above1        <= '0;
      center        <= '0;
      below1        <= '0;
      below2        <= '0;
      single_above  <= '0;
      single_center <= '0;
      single_below  <= '0;
    end else if (advance) begin
      above2        <= row_entering;
      above1        <= above2;
      center        <= above1;
      below1        <= center;
      below2        <= below1;
      single_above  <= single_next;
      single_center <= single_above;
      single_below  <= single_center;
    end
  end

  // Match weights
  logic [RADIUS_W-1:0] weight_space;
  logic [RADIUS_W-1:0] weight_time;
  logic [RADIUS_W-1:0] weight_bound;

  assign weight_space = class_weight(cfg, CLASS_SPACE);
  assign weight_time = class_weight(cfg, CLASS_TIME);
  assign weight_bound = class_weight(cfg, CLASS_BOUND);

  assign result_defects = center;

  // Per vertex, whether two or more spatial neighbors are defects, and whether anything at
  // distance 1 from it would crowd a defect next to it
  det_row_t two_near;
  det_row_t busy;

  for (genvar u = 0; u < DETECTORS; u++) begin : g_vertex
    localparam dir_e EDGE_X = lowest_boundary_dir(BASIS_X, det_t'(u));
    localparam dir_e EDGE_Z = lowest_boundary_dir(BASIS_Z, det_t'(u));

    dir_mask_t                around_next;
    dir_mask_t                around;
    dir_mask_t                far_single;
    logic                     pair;
    dir_e                     pair_dir;
    logic      [         3:0] spatial;
    logic      [         3:0] near_busy;
    logic                     crowded;
    dir_e                     edge_dir;
    dir_e                     lone_dir;
    logic                     lone;
    logic                     pair_named;
    logic      [RADIUS_W-1:0] radius;

    for (genvar corner = 0; corner < 4; corner++) begin : g_corner
      localparam det_row_t NEAR_X = neighbor_mask(BASIS_X, det_t'(u), dir_e'(corner + 1));
      localparam det_row_t NEAR_Z = neighbor_mask(BASIS_Z, det_t'(u), dir_e'(corner + 1));

      assign around_next[corner+1] = near_bit(above2, basis, NEAR_X, NEAR_Z);
      assign spatial[corner]       = near_bit(center, basis, NEAR_X, NEAR_Z);
      assign around[corner+1]      = spatial[corner];
      assign far_single[corner+1]  = near_bit(single_center, basis, NEAR_X, NEAR_Z);
      assign near_busy[corner]     = near_bit(busy, basis, NEAR_X, NEAR_Z);
    end

    // Stage one, layer t+2
    assign around_next[DIR_DOWN] = above1[u];
    assign around_next[DIR_UP] = row_entering[u];
    assign single_next[u] = exactly_one(around_next);

    // Pair rule, layer t. A vertex in single_center has exactly one bit in around, so
    // lowest_dir gives the direction of its partner.
    assign around[DIR_DOWN] = below1[u];
    assign around[DIR_UP] = above1[u];
    assign far_single[DIR_DOWN] = single_below[u];
    assign far_single[DIR_UP] = single_above[u];

    assign pair = cfg.predecoder_en && center[u] && single_center[u] &&
        ((around & far_single) != '0);
    assign pair_dir = lowest_dir(around);

    // Boundary rule, layer t. Every defect within two edges of u shows up as busy on a spatial
    // neighbor or as a timelike defect straight above or below, so no distance masks are needed.
    assign two_near[u] = (spatial & (spatial - 1'b1)) != '0;
    assign busy[u] = center[u] || two_near[u] || below1[u] || above1[u];
    assign crowded = (near_busy != '0) || below1[u] || above1[u] || below2[u] || above2[u];
    assign edge_dir = (basis == BASIS_Z) ? EDGE_Z : EDGE_X;
    assign lone_dir = (edge_dir != DIR_NONE) ? edge_dir
                    : (top_layer && open_top) ? DIR_UP : DIR_NONE;
    assign lone = cfg.predecoder_en && center[u] && !crowded && (lone_dir != DIR_NONE);

    // Status and the name of the match this vertex queues
    always_comb begin
      radius = '0;
      if (pair) begin
        radius = (pair_dir == DIR_DOWN || pair_dir == DIR_UP) ? weight_time : weight_space;
      end else if (lone) begin
        radius = (lone_dir == DIR_UP) ? weight_time : weight_bound;
      end
    end

    assign result_status[u] = '{in_cluster: center[u], radius: radius};
    assign pair_named = pair && (pair_dir inside {DIR_SW, DIR_SE, DIR_UP});
    assign result_names[u] = pair_named ? pair_dir : lone ? lone_dir : DIR_NONE;
  end

endmodule
