// Shared widths, encodings and graph helpers
package ufd_pkg;

  // Code and window geometry
  localparam int unsigned DETECTORS = 60;
  localparam int unsigned QUBITS = 121;
  localparam int unsigned WINDOW_LAYERS = 22;
  localparam int unsigned COMMIT_LAYERS = 11;
  localparam int unsigned DET_W = 6;
  localparam int unsigned LAYER_W = 5;
  localparam int unsigned VERTEX_W = LAYER_W + DET_W;
  localparam int unsigned QUBIT_W = 7;
  localparam int unsigned ROUND_W = 16;
  localparam int unsigned LAYER_COUNT_W = 5;

  // Window store ring
  localparam int unsigned STORE_ROUNDS = 64;
  localparam int unsigned SLOT_W = 6;
  localparam int unsigned BACKLOG_W = 7;

  // Growth status, two radius bits and a membership bit per vertex
  localparam int unsigned RADIUS_W = 2;
  localparam logic [RADIUS_W-1:0] RADIUS_MAX = 2'd3;

  // Capacity limits of one basis decode
  localparam int unsigned FUSION_QUEUE_DEPTH = 256;
  localparam int unsigned FUSION_PTR_W = 8;
  localparam int unsigned STEP_LIMIT = 63;
  localparam int unsigned STEP_W = 6;
  localparam int unsigned WALK_LIMIT = 2047;
  localparam int unsigned WALK_W = 11;
  // Read bound of a find, checked by assertions only
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned FIND_READ_LIMIT = 12;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned RANK_W = 4;
  localparam int unsigned CLUSTER_COUNT_W = 11;

  // Memories addressed by vertex {layer, detector}
  localparam int unsigned VERTEX_WORD_W = 16;
  localparam int unsigned VERTEX_TABLE_DEPTH = 1536;
  localparam int unsigned TREE_TABLE_DEPTH = 1024;
  localparam int unsigned TREE_WORD_W = 8;

  // Output stream
  localparam int unsigned AXIS_W = 32;
  localparam int unsigned TRAILER_BEATS = 9;

  typedef logic [DET_W-1:0] det_t;
  typedef logic [LAYER_W-1:0] layer_t;
  typedef logic [QUBIT_W-1:0] qubit_t;
  typedef logic [ROUND_W-1:0] round_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [DETECTORS-1:0] det_row_t;
  typedef logic [QUBITS-1:0] frame_t;
  typedef logic [WINDOW_LAYERS-1:0] flip_row_t;

  typedef enum logic {
    BASIS_X = 1'b0,
    BASIS_Z = 1'b1
  } basis_e;

  // Edge directions seen from a vertex; spatial codes follow the corner of the stabilizer
  typedef enum logic [2:0] {
    DIR_NONE = 3'd0,
    DIR_NW   = 3'd1,
    DIR_NE   = 3'd2,
    DIR_SW   = 3'd3,
    DIR_SE   = 3'd4,
    DIR_DOWN = 3'd5,
    DIR_UP   = 3'd6
  } dir_e;

  typedef enum logic [1:0] {
    CLASS_SPACE = 2'd0,
    CLASS_TIME  = 2'd1,
    CLASS_BOUND = 2'd2
  } edge_class_e;

  typedef struct packed {
    layer_t layer;
    det_t   det;
  } vertex_t;

  // The boundary vertex sits just past the last layer, so every table keeps a plain {layer, detector} address
  localparam vertex_t BOUNDARY_VERTEX = '{layer: 5'd22, det: 6'd0};

  typedef struct packed {
    logic                in_cluster;
    logic [RADIUS_W-1:0] radius;
  } status_t;

  typedef status_t [DETECTORS-1:0] status_row_t;

  typedef struct packed {
    vertex_t vertex;
    dir_e    dir;
  } edge_ref_t;

  typedef struct packed {
    logic [1:0] weight_space;
    logic [1:0] weight_time;
    logic [1:0] weight_bound;
    logic       predecoder_en;
  } cfg_t;

  // Basis decode context, held stable by the scheduler from basis_start to finish or abort
  typedef struct packed {
    basis_e               basis;
    slot_t                base_slot;
    logic [LAYER_COUNT_W-1:0] layers;
    logic                 open_top;
    logic                 apply_carry;
    cfg_t                 cfg;
  } basis_ctx_t;

  // Experiment marks that travel with each stored round
  typedef struct packed {
    logic framing;
    logic out_of_sequence;
    logic lost_final;
  } exp_flags_t;

  // The accessors below read a field of a wider word, which Verilator reports as unused bits
  /* verilator lint_off UNUSEDSIGNAL */

  // Vertex table word: a root holds rank, parity and boundary, any other vertex its parent
  typedef struct packed {
    logic                root;
    logic [3:0]          spare;
    logic [RANK_W-1:0]   rank;
    logic [4:0]          pad;
    logic                parity;
    logic                boundary;
  } root_word_t;

  function automatic logic [VERTEX_WORD_W-1:0] root_word(logic [RANK_W-1:0] rank, logic parity,
                                                         logic boundary);
    root_word_t word;
    word = '{root: 1'b1, spare: '0, rank: rank, pad: '0, parity: parity, boundary: boundary};
    return word;
  endfunction

  function automatic logic [VERTEX_WORD_W-1:0] child_word(vertex_t parent);
    return {1'b0, 4'd0, parent};
  endfunction

  function automatic logic word_is_root(logic [VERTEX_WORD_W-1:0] word);
    return word[VERTEX_WORD_W-1];
  endfunction

  function automatic vertex_t word_parent(logic [VERTEX_WORD_W-1:0] word);
    return word[VERTEX_W-1:0];
  endfunction

  function automatic logic [RANK_W-1:0] word_rank(logic [VERTEX_WORD_W-1:0] word);
    root_word_t fields;
    fields = word;
    return fields.rank;
  endfunction

  function automatic logic word_parity(logic [VERTEX_WORD_W-1:0] word);
    return word[1];
  endfunction

  function automatic logic word_boundary(logic [VERTEX_WORD_W-1:0] word);
    return word[0];
  endfunction

  // A field value of 0 grows like 1
  function automatic logic [1:0] effective_weight(logic [1:0] field);
    return (field == 2'd0) ? 2'd1 : field;
  endfunction

  function automatic dir_e opposite_dir(dir_e dir);
    case (dir)
      DIR_NW:   return DIR_SE;
      DIR_NE:   return DIR_SW;
      DIR_SW:   return DIR_NE;
      DIR_SE:   return DIR_NW;
      DIR_DOWN: return DIR_UP;
      DIR_UP:   return DIR_DOWN;
      DIR_NONE: return DIR_NONE;
      default: return DIR_NONE;
    endcase
  endfunction

  function automatic logic is_spatial(dir_e dir);
    return (dir >= DIR_NW) && (dir <= DIR_SE);
  endfunction

  function automatic det_t spatial_neighbor(basis_e basis, det_t det, dir_e dir);
    logic [1:0] corner;
    corner = 2'(dir - DIR_NW);
    return (basis == BASIS_X) ? ufd_graph_pkg::NEIGHBOR_X[det][corner]
                              : ufd_graph_pkg::NEIGHBOR_Z[det][corner];
  endfunction

  function automatic qubit_t spatial_qubit(basis_e basis, det_t det, dir_e dir);
    logic [1:0] corner;
    corner = 2'(dir - DIR_NW);
    return (basis == BASIS_X) ? ufd_graph_pkg::QUBIT_X[det][corner]
                              : ufd_graph_pkg::QUBIT_Z[det][corner];
  endfunction

  function automatic logic on_logical(basis_e basis, qubit_t qubit);
    return (basis == BASIS_X) ? ufd_graph_pkg::LOGICAL_X[qubit] : ufd_graph_pkg::LOGICAL_Z[qubit];
  endfunction

  // Whether the edge exists in a window of the given layer count
  function automatic logic edge_exists(basis_e basis, vertex_t vertex, dir_e dir,
                                       logic [LAYER_COUNT_W-1:0] layers, logic open_top);
    case (dir)
      DIR_NW, DIR_NE, DIR_SW, DIR_SE:
        return spatial_neighbor(basis, vertex.det, dir) != ufd_graph_pkg::GRAPH_NONE;
      DIR_DOWN: return vertex.layer != '0;
      DIR_UP:   return (LAYER_COUNT_W'(vertex.layer) + 1'b1 < layers) || open_top;
      DIR_NONE: return 1'b0;
      default: return 1'b0;
    endcase
  endfunction

  // Far end of an existing edge; boundary and future edges end on the boundary vertex
  function automatic vertex_t edge_far_end(basis_e basis, vertex_t vertex, dir_e dir,
                                           logic [LAYER_COUNT_W-1:0] layers);
    det_t far_det;
    case (dir)
      DIR_NW, DIR_NE, DIR_SW, DIR_SE: begin
        far_det = spatial_neighbor(basis, vertex.det, dir);
        return (far_det == ufd_graph_pkg::GRAPH_BOUNDARY) ? BOUNDARY_VERTEX
                                                         : '{layer: vertex.layer, det: far_det};
      end
      DIR_DOWN: return '{layer: vertex.layer - 1'b1, det: vertex.det};
      DIR_UP: begin
        return (LAYER_COUNT_W'(vertex.layer) + 1'b1 < layers) ?
            '{layer: vertex.layer + 1'b1, det: vertex.det} : BOUNDARY_VERTEX;
      end
      DIR_NONE: return BOUNDARY_VERTEX;
      default: return BOUNDARY_VERTEX;
    endcase
  endfunction

  function automatic edge_class_e edge_class(basis_e basis, vertex_t vertex, dir_e dir);
    if (dir == DIR_DOWN || dir == DIR_UP) begin
      return CLASS_TIME;
    end
    return (spatial_neighbor(basis, vertex.det, dir) == ufd_graph_pkg::GRAPH_BOUNDARY) ?
        CLASS_BOUND : CLASS_SPACE;
  endfunction

  function automatic logic [1:0] class_weight(cfg_t cfg, edge_class_e cls);
    case (cls)
      CLASS_SPACE: return effective_weight(cfg.weight_space);
      CLASS_TIME:  return effective_weight(cfg.weight_time);
      CLASS_BOUND: return effective_weight(cfg.weight_bound);
      default: return effective_weight(cfg.weight_bound);
    endcase
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
