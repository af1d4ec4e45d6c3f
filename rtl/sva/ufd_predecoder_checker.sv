// Consistency of the predecoder's status rows and match names
module ufd_predecoder_checker
  import ufd_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input basis_e                          basis,
    input logic        [LAYER_COUNT_W-1:0] layers,
    input logic                            open_top,
    input cfg_t                            cfg,
    input logic                            clear,
    input logic                            advance,
    input logic                            wants_row,
    input logic                            finished,
    input logic                            result_valid,
    input layer_t                          result_layer,
    input det_row_t                        result_defects,
    input status_row_t                     result_status,
    input dir_e        [    DETECTORS-1:0] result_names
);

  logic [RADIUS_W-1:0] weight_space;
  logic [RADIUS_W-1:0] weight_time;
  logic [RADIUS_W-1:0] weight_bound;
  logic                top_layer;

  assign weight_space = class_weight(cfg, CLASS_SPACE);
  assign weight_time  = class_weight(cfg, CLASS_TIME);
  assign weight_bound = class_weight(cfg, CLASS_BOUND);
  assign top_layer    = LAYER_COUNT_W'(result_layer) + 1'b1 == layers;

  // Step sequence
  a_layer_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> result_layer < layers);

  a_rows_before_results :
  assert property (@(posedge clk) disable iff (!rst_n) finished |-> !wants_row && !result_valid);

  a_layers_ascend :
  assert property (@(posedge clk) disable iff (!rst_n)
    advance && !clear && result_valid && !top_layer |=> result_valid &&
        result_layer == $past(
      result_layer
  ) + 1'b1);

  a_results_known :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> !$isunknown(
      {result_defects, result_status, result_names}
  ));

  for (genvar u = 0; u < DETECTORS; u++) begin : g_vertex
    logic                matched;
    logic [RADIUS_W-1:0] radius;
    dir_e                name;
    det_t                near;
    logic                spatial_name;

    assign matched      = result_status[u].radius != '0;
    assign radius       = result_status[u].radius;
    assign name         = result_names[u];
    assign spatial_name = is_spatial(name);
    assign near         = spatial_name ? spatial_neighbor(basis, det_t'(u), name) : '0;

    a_status_defect :
    assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> result_status[u].in_cluster == result_defects[u]);

    a_matched_is_defect :
    assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && matched |-> result_defects[u] && cfg.predecoder_en);

    a_radius_is_weight :
    assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && matched |-> radius == weight_space || radius == weight_time ||
                                  radius == weight_bound);

    a_name_on_match :
    assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && name != DIR_NONE |-> matched && name != DIR_DOWN);

    // A spatial name is either a boundary edge or the lower end of a pair in this layer
    a_spatial_name :
    assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && spatial_name |->
          (near == ufd_graph_pkg::GRAPH_BOUNDARY && radius == weight_bound) ||
          ((name == DIR_SW || name == DIR_SE) && near < det_t'(DETECTORS) &&
           result_status[near].radius == weight_space && radius == weight_space));

    a_future_name :
    assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && name == DIR_UP && top_layer |-> open_top && radius == weight_time);
  end

endmodule

bind ufd_predecoder ufd_predecoder_checker u_predecoder_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .basis         (basis),
    .layers        (layers),
    .open_top      (open_top),
    .cfg           (cfg),
    .clear         (clear),
    .advance       (advance),
    .wants_row     (wants_row),
    .finished      (finished),
    .result_valid  (result_valid),
    .result_layer  (result_layer),
    .result_defects(result_defects),
    .result_status (result_status),
    .result_names  (result_names)
);
