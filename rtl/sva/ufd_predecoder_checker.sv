// Consistency of the predecoder's status rows and match names
module ufd_predecoder_checker
  import ufd_pkg::*;
#(
    parameter int unsigned GROUP  = 8,
    parameter int unsigned GROUPS = (DETECTORS + GROUP - 1) / GROUP
) (
    input logic                            clk,
    input logic                            rst_n,
    input basis_e                          basis,
    input logic        [LAYER_COUNT_W-1:0] layers,
    input logic                            open_top,
    input cfg_t                            cfg,
    input logic                            clear,
    input logic                            prime,
    input logic                            priming,
    input logic                            advance,
    input logic                            wants_row,
    input logic                            finished,
    input logic                            result_valid,
    input layer_t                          result_layer,
    input det_row_t                        result_defects,
    input status_row_t                     result_status,
    input logic                            row_ready,
    input det_row_t                        row_in,
    input logic        [       GROUPS-1:0] pick_group,
    input logic        [        GROUP-1:0] pick_offset,
    input dir_e                            pick_dir,
    input det_row_t                        entering,
    input det_row_t                        above,
    input det_row_t                        below,
    input det_row_t                        below_others
);

  logic [RADIUS_W-1:0] weight_pair;
  logic [RADIUS_W-1:0] weight_time;
  logic [RADIUS_W-1:0] weight_bound;
  logic [RADIUS_W-1:0] lowest_weight;
  logic                top_layer;

  assign weight_time  = class_weight(cfg, CLASS_TIME);
  assign weight_bound = class_weight(cfg, CLASS_BOUND);
  assign lowest_weight = (class_weight(cfg, CLASS_SPACE) < weight_time) ?
      ((class_weight(cfg, CLASS_SPACE) < weight_bound) ? class_weight(cfg, CLASS_SPACE) : weight_bound) :
      ((weight_time < weight_bound) ? weight_time : weight_bound);
  assign weight_pair  = lowest_weight - 1'b1;
  assign top_layer    = LAYER_COUNT_W'(result_layer) + 1'b1 == layers;

  // Step sequence
  a_window_size :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> layers <= LAYER_COUNT_W'(WINDOW_LAYERS));

  a_layer_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> result_layer < layers);

  a_rows_before_results :
  assert property (@(posedge clk) disable iff (!rst_n) finished |-> !wants_row && !result_valid);

  a_layers_ascend :
  assert property (@(posedge clk) disable iff (!rst_n)
    advance && !clear && result_valid && !top_layer |=> result_layer == $past(
      result_layer
  ) + 1'b1);

  // Zero rows are shifted in during prime and the cycle after it, so no layer may enter then
  a_no_row_while_priming :
  assert property (@(posedge clk) disable iff (!rst_n) (prime || priming) && advance |-> !wants_row);

  // Layer t-2 in the X graph's order, which the predecoder keeps only as below_others
  det_row_t below2;
  det_row_t below_near;

  always_ff @(posedge clk) begin
    if (clear) begin
      below2 <= '0;
    end else if (advance) begin
      below2 <= below;
    end
  end

  always_comb begin
    det_t neighbor;
    for (int unsigned det = 0; det < DETECTORS; det++) begin
      below_near[det] = 1'b0;
      for (int code = int'(DIR_NW); code <= int'(DIR_SE); code++) begin
        neighbor = spatial_neighbor(BASIS_X, det_t'(det), dir_e'(code));
        if (neighbor < det_t'(DETECTORS)) begin
          below_near[det] = below_near[det] || below[neighbor];
        end
      end
    end
  end

  // The vertex below has a defect neighbor other than the vertex above it
  a_below_others :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid |-> below_others == (below_near | below2));

  // Window edges: rows below layer 0 and above the top are zero
  a_bottom_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && result_layer == '0 |-> below == '0 && below_others == '0);

  a_bottom_edge_far :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && result_layer == layer_t'(1) |-> below_others == below_near);

  a_top_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && top_layer |-> above == '0 && entering == '0);

  logic second_top;

  assign second_top = LAYER_COUNT_W'(result_layer) + LAYER_COUNT_W'(2'd2) == layers;

  a_top_edge_far :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && second_top |-> entering == '0);

  // The defect row of a result is the row taken two steps before, in the basis's own order
  det_row_t taken_1;
  det_row_t taken_2;

  always_ff @(posedge clk) begin
    if (clear) begin
      taken_1 <= '0;
      taken_2 <= '0;
    end else if (advance) begin
      taken_1 <= (wants_row && row_ready) ? row_in : '0;
      taken_2 <= taken_1;
    end
  end

  a_defects_as_taken :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> result_defects == taken_2);

  a_results_known :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> !$isunknown(
      {result_defects, result_status, pick_dir}
  ));

  for (genvar u = 0; u < DETECTORS; u++) begin : g_vertex
    logic matched;

    assign matched = result_status[u].radius != '0;

    a_status_defect :
    assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> result_status[u].in_cluster == result_defects[u]);

    a_matched_is_defect :
    assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && matched |-> result_defects[u] && cfg.predecoder_en);

    a_radius_is_weight :
    assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && matched |-> result_status[u].radius == weight_pair ||
                                  result_status[u].radius == weight_time ||
                                  result_status[u].radius == weight_bound);
  end

  // Name of the picked vertex
  logic                    picked_one;
  det_t                    picked;
  logic     [RADIUS_W-1:0] radius;
  logic                    spatial_name;
  det_t                    near;

  // The parent picks a vertex as its group and its offset in the group, both one-hot
  det_row_t                pick;

  always_comb begin
    for (int unsigned det = 0; det < DETECTORS; det++) begin
      pick[det] = pick_group[det/GROUP] && pick_offset[det%GROUP];
    end
  end

  a_pick_parts :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      pick_group
  ) && $onehot0(
      pick_offset
  ) && ((pick_group == '0) == (pick_offset == '0)));

  always_comb begin
    picked = '0;
    for (int unsigned det = 0; det < DETECTORS; det++) begin
      if (pick[det]) begin
        picked = det_t'(det);
      end
    end
  end

  assign picked_one   = $onehot(pick);
  assign radius       = result_status[picked].radius;
  assign spatial_name = is_spatial(pick_dir);
  assign near         = spatial_name ? spatial_neighbor(basis, picked, pick_dir) : '0;

  a_no_pick_no_name :
  assert property (@(posedge clk) disable iff (!rst_n) pick == '0 |-> pick_dir == DIR_NONE);

  a_name_on_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && picked_one && pick_dir != DIR_NONE |-> result_defects[picked] &&
                                                            pick_dir != DIR_DOWN);

  // A spatial name is either a boundary edge or the lower end of a pair in this layer
  a_spatial_name :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && picked_one && spatial_name |->
        (near == ufd_graph_pkg::GRAPH_BOUNDARY && radius == weight_bound) ||
        ((pick_dir == DIR_SW || pick_dir == DIR_SE) && near < det_t'(DETECTORS) &&
         result_defects[near] && result_status[near].radius == weight_pair &&
         radius == weight_pair));

  a_future_name :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && picked_one && pick_dir == DIR_UP && top_layer |-> open_top &&
                                                                     radius == weight_time);

endmodule

bind ufd_predecoder ufd_predecoder_checker #(
    .GROUP (GROUP),
    .GROUPS(GROUPS)
) u_predecoder_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .basis         (basis),
    .layers        (layers),
    .open_top      (open_top),
    .cfg           (cfg),
    .clear         (clear),
    .prime         (prime),
    .priming       (priming),
    .advance       (advance),
    .wants_row     (wants_row),
    .finished      (finished),
    .result_valid  (result_valid),
    .result_layer  (result_layer),
    .result_defects(result_defects),
    .result_status (result_status),
    .row_ready     (row_ready),
    .row_in        (row_in),
    .pick_group    (pick_group),
    .pick_offset   (pick_offset),
    .pick_dir      (pick_dir),
    .entering      (entering),
    .above         (above),
    .below         (below),
    .below_others  (below_others)
);
