// Predecoder of one basis decode, fed one defect row per step in layer order.
// We hold layers t-1 to t+1 in registers, with one bit per vertex for layer t-2, and read layer
// t+2 from the row entering, so the status row of layer t is ready in the step that offers row
// t+2. The rules are built for the X graph only, because a quarter turn of the lattice maps the
// Z graph onto it, and Z rows are turned on entry and back at the output. The parent picks one
// vertex at a time, as a one-hot group and offset, and gets its match's name.
module ufd_predecoder
  import ufd_pkg::*;
#(
    parameter int unsigned GROUP  = 8,
    parameter int unsigned GROUPS = (DETECTORS + GROUP - 1) / GROUP
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  basis_e                          basis,
    input  logic        [LAYER_COUNT_W-1:0] layers,
    input  logic                            open_top,
    input  cfg_t                            cfg,
    input  logic                            clear,
    input  logic                            prime,
    input  logic                            advance,
    input  logic                            row_ready,
    input  det_row_t                        row_in,
    input  logic        [       GROUPS-1:0] pick_group,
    input  logic        [        GROUP-1:0] pick_offset,
    output logic                            wants_row,
    output logic                            finished,
    output logic                            result_valid,
    output layer_t                          result_layer,
    output det_row_t                        result_defects,
    output status_row_t                     result_status,
    output dir_e                            pick_dir
);

  // The result of a step belongs to the layer two rows behind the one entering
  localparam int unsigned RESULT_LAG = 2;
  localparam int unsigned STEP_COUNT_W = LAYER_COUNT_W + 1;
  localparam int unsigned CORNERS = 4;
  localparam int unsigned SIDE = 11;
  localparam int unsigned NO_QUBIT = 127;

  // Corner directions as array indices
  localparam logic [1:0] NW = 2'd0;
  localparam logic [1:0] NE = 2'd1;
  localparam logic [1:0] SW = 2'd2;
  localparam logic [1:0] SE = 2'd3;

  // Match class of a vertex, which selects its weight
  localparam logic [1:0] MATCH_SPACE = 2'd1;
  localparam logic [1:0] MATCH_TIME = 2'd2;
  localparam logic [1:0] MATCH_BOUND = 2'd3;

  typedef logic [2:0] dir_bits_t;

  // One-hot mask of a spatial neighbor, empty for the boundary and missing edges
  function automatic det_row_t neighbor_mask(basis_e graph, det_t det, dir_e dir);
    det_t near;
    near = spatial_neighbor(graph, det, dir);
    return (near < det_t'(DETECTORS)) ? det_row_t'(1) << near : '0;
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

  // Z detector that a quarter turn puts in the place of X detector det. Qubit (i, j) goes to
  // (j, 10 - i), and the corner that holds it turns from NW to NE, NE to SE, SE to SW, SW to NW.
  function automatic det_t turned_det(det_t det);
    logic [1:0] corner;
    logic [1:0] turned_corner;
    int         qubit;
    int         turned_qubit;
    det_t       found;
    corner = 0;
    while (ufd_graph_pkg::QUBIT_X[det][corner] == 7'(NO_QUBIT)) begin
      corner++;
    end
    qubit = int'(ufd_graph_pkg::QUBIT_X[det][corner]);
    turned_qubit = 0;
    for (int row = 0; row < int'(SIDE); row++) begin
      for (int column = 0; column < int'(SIDE); column++) begin
        if (qubit == row * int'(SIDE) + column) begin
          turned_qubit = column * int'(SIDE) + int'(SIDE) - 1 - row;
        end
      end
    end
    case (corner)
      NW:      turned_corner = NE;
      NE:      turned_corner = SE;
      SW:      turned_corner = NW;
      default: turned_corner = SW;
    endcase
    found = '0;
    for (int z = 0; z < int'(DETECTORS); z++) begin
      if (int'(ufd_graph_pkg::QUBIT_Z[z][turned_corner]) == turned_qubit) begin
        found = det_t'(z);
      end
    end
    return found;
  endfunction

  // Step count and window position
  logic [STEP_COUNT_W-1:0] steps;
  logic [STEP_COUNT_W-1:0] layer_count;
  logic                    top_layer;
  logic                    row_present;
  logic                    open_future;

  assign layer_count  = STEP_COUNT_W'(layers);
  assign wants_row    = steps < layer_count;
  assign row_present  = row_ready || !wants_row;
  assign finished     = steps >= layer_count + STEP_COUNT_W'(RESULT_LAG);
  assign result_valid = (steps >= STEP_COUNT_W'(RESULT_LAG)) && !finished && row_present;
  assign result_layer = layer_t'(steps - STEP_COUNT_W'(RESULT_LAG));
  assign top_layer    = steps == layer_count + STEP_COUNT_W'(RESULT_LAG - 1);
  assign open_future  = top_layer && open_top;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      steps <= '0;
    end else if (advance && !finished) begin
      steps <= steps + 1'b1;
    end
  end

  // The rows are not cleared. Instead, zero rows are shifted in during the prime cycle, which
  // opens the basis, and the cycle after it, before the parent can offer layer 0. Above and
  // center then hold zeros when layer 0 enters, and the first two steps pass them on to below
  // and below_others. An abort clears only the step count, because the rows still feed the
  // result that may leave in the abort cycle.
  logic priming;
  logic shifting;
  logic feeding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priming <= 1'b0;
    end else begin
      priming <= prime;
    end
  end

  assign shifting = advance || prime || priming;
  assign feeding  = wants_row && !prime && !priming;

  // Rows on the X graph. In place of layer t-2 we keep whether each vertex of layer t-1 has a
  // defect neighbor other than the vertex above it, which is all the rules need of that layer.
  det_row_t entering;
  det_row_t above;
  det_row_t center;
  det_row_t below;
  det_row_t below_others;
  det_row_t any_near;

  for (genvar s = 0; s < DETECTORS; s++) begin : g_turn_in
    localparam det_t TURNED = turned_det(det_t'(s));

    assign entering[s] = feeding && ((basis == BASIS_Z) ? row_in[TURNED] : row_in[s]);
  end

  // Rows past the top are zero because no row is fed after the last layer
  always_ff @(posedge clk) begin
    if (shifting) begin
      above        <= entering;
      center       <= above;
      below        <= center;
      below_others <= any_near | below;
    end
  end

  // Radii are zero while the predecoder is off, so the rules themselves need no enable. Both ends
  // of a pair start one below the lowest class weight. A higher radius would count their other
  // edges as grown, and growth would never examine them once a later cluster revives the pair.
  logic [RADIUS_W-1:0] lowest_weight;
  logic [RADIUS_W-1:0] weight_pair;
  logic [RADIUS_W-1:0] weight_time;
  logic [RADIUS_W-1:0] weight_bound;

  always_comb begin
    lowest_weight = class_weight(cfg, CLASS_SPACE);
    if (class_weight(cfg, CLASS_TIME) < lowest_weight) begin
      lowest_weight = class_weight(cfg, CLASS_TIME);
    end
    if (class_weight(cfg, CLASS_BOUND) < lowest_weight) begin
      lowest_weight = class_weight(cfg, CLASS_BOUND);
    end
  end

  assign weight_pair  = cfg.predecoder_en ? lowest_weight - 1'b1 : '0;
  assign weight_time  = cfg.predecoder_en ? class_weight(cfg, CLASS_TIME) : '0;
  assign weight_bound = cfg.predecoder_en ? class_weight(cfg, CLASS_BOUND) : '0;

  // Rules per vertex of layer t
  det_row_t    two_near;
  det_row_t    pair_end;
  det_row_t    lone;
  det_row_t    class_low;
  det_row_t    class_high;
  det_row_t    sw_or_below;
  det_row_t    near_se;
  det_row_t    near_ne;
  status_row_t status;
  status_row_t status_turned;

  for (genvar s = 0; s < DETECTORS; s++) begin : g_vertex
    localparam det_t TURNED = turned_det(det_t'(s));
    localparam logic BESIDE_BOUNDARY = lowest_boundary_dir(BASIS_X, det_t'(s)) != DIR_NONE;

    logic [ CORNERS-1:0] near;
    logic [ CORNERS-1:0] near_above;
    logic [ CORNERS-1:0] near_two;
    logic [ CORNERS-1:0] near_pair_end;
    logic                timelike;
    logic                one_near;
    logic                above_others;
    logic                space_pair;
    logic                time_pair;
    logic                crowded;
    logic [         1:0] match_class;
    logic [RADIUS_W-1:0] radius;

    for (genvar corner = 0; corner < CORNERS; corner++) begin : g_corner
      localparam det_row_t NEAR_X = neighbor_mask(BASIS_X, det_t'(s), dir_e'(corner + 1));

      assign near[corner]          = (center & NEAR_X) != '0;
      assign near_above[corner]    = (above & NEAR_X) != '0;
      assign near_two[corner]      = (two_near & NEAR_X) != '0;
      assign near_pair_end[corner] = (pair_end & NEAR_X) != '0;
    end

    assign sw_or_below[s] = near[SW] || below[s];
    assign near_se[s] = near[SE];
    assign near_ne[s] = near[NE];

    // Pair rule. The partner above or below is single when nothing else touches it.
    assign any_near[s] = near != '0;
    assign two_near[s] = ((near[NW] || near[NE]) && (near[SW] || near[SE])) ||
        (near[NW] && near[NE]) || (near[SW] && near[SE]);
    assign timelike = below[s] || above[s];
    assign one_near = any_near[s] ? !two_near[s] && !timelike : below[s] ^ above[s];
    assign pair_end[s] = center[s] && one_near;
    assign above_others = (near_above != '0) || entering[s];
    assign space_pair = pair_end[s] && (near_pair_end != '0);
    assign time_pair = pair_end[s] && ((above[s] && !above_others) ||
                                       (below[s] && !below_others[s]));

    // Boundary rule. Every defect within two edges of s is a spatial neighbor, a defect two
    // edges away that makes a neighbor see two, straight above or below s, or a neighbor of the
    // vertex above or below, so no distance masks are needed. Without a boundary edge only the
    // future edge of the top layer can match, and nothing lies above the top layer.
    if (BESIDE_BOUNDARY) begin : g_beside
      assign crowded = any_near[s] || (near_two != '0) || timelike || below_others[s] ||
          above_others;
      assign lone[s] = center[s] && !crowded;
    end else begin : g_inner
      assign crowded = any_near[s] || (near_two != '0) || below[s] || below_others[s];
      assign lone[s] = center[s] && !crowded && open_future;
    end

    // Status. A lone defect with no boundary edge is matched on its future edge, which is a
    // timelike one.
    assign class_low[s]  = space_pair || (lone[s] && BESIDE_BOUNDARY);
    assign class_high[s] = time_pair || lone[s];
    assign match_class   = {class_high[s], class_low[s]};

    always_comb begin
      case (match_class)
        MATCH_SPACE: radius = weight_pair;
        MATCH_TIME:  radius = time_pair ? weight_pair : weight_time;
        MATCH_BOUND: radius = weight_bound;
        default:     radius = '0;
      endcase
    end

    assign status[s] = '{in_cluster: center[s], radius: radius};
    assign status_turned[TURNED] = status[s];
  end

  // Turning back
  for (genvar det = 0; det < DETECTORS; det++) begin : g_turn_out
    assign result_status[det]  = (basis == BASIS_Z) ? status_turned[det] : status[det];
    assign result_defects[det] = result_status[det].in_cluster;
  end

  // Name of the picked vertex, from its match class. The lower end of a space pair names it
  // toward SW or SE in the basis's own directions, and a Z partner to the SE or NE of the turned
  // graph lies SW or SE. A time pair is named UP by its lower end, and so is a lone defect
  // matched on its future edge. A lone defect beside the boundary is named on its lowest
  // boundary edge. A pair end has exactly one partner, so a SW partner and one below never
  // meet, and both are looked up with one select.
  det_row_t picked;
  dir_bits_t edge_x_each[DETECTORS];
  dir_bits_t edge_z_each[DETECTORS];
  dir_bits_t picked_edge_x;
  dir_bits_t picked_edge_z;

  for (genvar s = 0; s < DETECTORS; s++) begin : g_turn_pick
    localparam det_t TURNED = turned_det(det_t'(s));
    localparam dir_e EDGE_X = lowest_boundary_dir(BASIS_X, det_t'(s));
    localparam dir_e EDGE_Z = lowest_boundary_dir(BASIS_Z, TURNED);
    localparam int unsigned GROUP_X = s / GROUP;
    localparam int unsigned OFFSET_X = s % GROUP;
    localparam int unsigned TURNED_NUMBER = 32'(TURNED);
    localparam int unsigned GROUP_Z = TURNED_NUMBER / GROUP;
    localparam int unsigned OFFSET_Z = TURNED_NUMBER % GROUP;

    assign picked[s] = (basis == BASIS_Z) ? pick_group[GROUP_Z] && pick_offset[OFFSET_Z] :
        pick_group[GROUP_X] && pick_offset[OFFSET_X];
    assign edge_x_each[s] = picked[s] ? EDGE_X : DIR_NONE;
    assign edge_z_each[s] = picked[s] ? EDGE_Z : DIR_NONE;
  end

  always_comb begin
    picked_edge_x = '0;
    picked_edge_z = '0;
    for (int unsigned s = 0; s < DETECTORS; s++) begin
      picked_edge_x = picked_edge_x | edge_x_each[s];
      picked_edge_z = picked_edge_z | edge_z_each[s];
    end
  end

  logic [1:0] picked_class;
  logic       picked_sw_or_below;
  logic       picked_se;
  logic       picked_ne;

  assign picked_class[0]    = (picked & class_low) != '0;
  assign picked_class[1]    = (picked & class_high) != '0;
  assign picked_sw_or_below = (picked & sw_or_below) != '0;
  assign picked_se          = (picked & near_se) != '0;
  assign picked_ne          = (picked & near_ne) != '0;

  always_comb begin
    pick_dir = DIR_NONE;
    if (cfg.predecoder_en) begin
      case (picked_class)
        MATCH_SPACE: begin
          if ((basis == BASIS_Z) ? picked_se : picked_sw_or_below) begin
            pick_dir = DIR_SW;
          end else if ((basis == BASIS_Z) ? picked_ne : picked_se) begin
            pick_dir = DIR_SE;
          end
        end
        MATCH_TIME: begin
          if (!picked_sw_or_below) begin
            pick_dir = DIR_UP;
          end
        end
        MATCH_BOUND: begin
          pick_dir = dir_e'((basis == BASIS_Z) ? picked_edge_z : picked_edge_x);
        end
        default: begin
          pick_dir = DIR_NONE;
        end
      endcase
    end
  end

endmodule
